// ============================================================================
// hld_tb_conv_probe_tests.cpp : random starting-vector faults and solve window
// ============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <deque>
#include <functional>
#include <limits>
#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_slot.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const int kTerms = 8;
const int kBins = 64;
const int kWords = 2 * kHldEngMaxBasis;
const int64_t kLutMin = -131072;
const int64_t kLutMax = 131071;
const int64_t kStoreMax = 8388607;
const uint32_t kSlotMin = 64;
const int64_t kStatusLag = 3;
const int64_t kEarliest = std::numeric_limits<int64_t>::min() / 4;

std::string num(int64_t v) { return std::to_string(v); }

int32_t sext24(uint32_t v) { return int32_t(v << 8) >> 8; }

// ============================================================================
// Basis, starting vectors and their conversion
// ============================================================================
struct Basis {
  int count = 0;
  int term[kHldEngMaxBasis] = {};
  int power[kHldEngMaxBasis] = {};
  uint32_t term_cfg[kTerms] = {};
  bool recommended = false;
};

// word 2j holds the real part of entry j, word 2j + 1 its imaginary part
using Vector = std::array<int32_t, kWords>;

// R[i][p] of section 6.4, 32768 * ((2i + 1) / 128)^p on exact integers. The
// numerator is odd, so the rounding never meets a tie.
int64_t rpow(int bin, int power) {
  int64_t odd = 2 * bin + 1, value = 1;
  for (int k = 0; k < power; k++) value *= odd;
  int shift = 7 * power - 15;
  if (shift <= 0) return value << -shift;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

// LUT entries of a starting-vector conversion (section 6.5, Hf = 63) that
// leave the signed 18-bit range, the first by bin and then by term
struct Overflow {
  int entries = 0;
  int term = -1;
  int bin = -1;
  bool imag = false;
};

Overflow overflow(const Vector& v, const Basis& b) {
  Overflow o;
  for (int i = 0; i < kBins; i++)
    for (int t = 0; t < kTerms; t++)
      for (int part = 0; part < 2; part++) {
        int64_t sum = 0;
        for (int j = 0; j < b.count; j++)
          if (b.term[j] == t) sum += int64_t(v[size_t(2 * j + part)]) * rpow(i, b.power[j]);
        int64_t entry = (sum + (int64_t(1) << 14)) >> 15;
        if (entry >= kLutMin && entry <= kLutMax) continue;
        if (!o.entries) {
          o.term = t;
          o.bin = i;
          o.imag = part != 0;
        }
        o.entries++;
      }
  return o;
}

std::string fault_text(const Overflow& o) {
  if (!o.entries) return "good";
  return "faulting at term " + num(o.term) + " bin " + num(o.bin) + (o.imag ? " im" : " re") + " (" + num(o.entries) +
         " entries out of range)";
}

// the model's own conversion, which must agree
bool model_converts(const Vector& v, const Basis& b) {
  HldEngCoef coef[kHldEngMaxBasis];
  HldEngBasis basis;
  basis.count = b.count;
  for (int j = 0; j < kHldEngMaxBasis; j++) {
    coef[j].re = v[size_t(2 * j)];
    coef[j].im = v[size_t(2 * j + 1)];
    basis.term[j] = b.term[j];
    basis.power[j] = b.power[j];
  }
  for (int t = 0; t < kTerms; t++) {
    basis.sig_delay[t] = int((b.term_cfg[t] >> 1) & 3);
    basis.env_delay[t] = int((b.term_cfg[t] >> 3) & 3);
  }
  HldEngTables tables;
  return hld_eng_convert(coef, basis, b.term_cfg, 63, &tables);
}

// recommended sets of section 6.9
struct TermRow {
  int term, first, last;
  uint32_t cfg;
};
const TermRow kSet24[] = {{0, 0, 6, 0x00}, {1, 0, 4, 0x0A}, {2, 0, 4, 0x14}, {3, 1, 4, 0x08}, {4, 0, 2, 0x1E}};
const TermRow kSet32[] = {{0, 0, 7, 0x00}, {1, 0, 6, 0x0A}, {2, 0, 6, 0x14},
                          {3, 1, 4, 0x08}, {4, 0, 2, 0x1E}, {5, 1, 3, 0x02}};

Basis make_basis(HldRng& rng) {
  Basis b;
  if (rng.chance(0.25)) {
    bool full = rng.chance(0.5);
    b.recommended = true;
    for (const TermRow& row : full ? std::vector<TermRow>(std::begin(kSet32), std::end(kSet32))
                                   : std::vector<TermRow>(std::begin(kSet24), std::end(kSet24))) {
      b.term_cfg[row.term] = row.cfg;
      for (int p = row.first; p <= row.last; p++) {
        b.term[b.count] = row.term;
        b.power[b.count] = p;
        b.count++;
      }
    }
    return b;
  }

  // distinct term and power pairs with random delays
  b.count = rng.range(1, kHldEngMaxBasis);
  std::vector<int> pairs(64);
  for (int k = 0; k < 64; k++) pairs[size_t(k)] = k;
  for (int k = 63; k > 0; k--) std::swap(pairs[size_t(k)], pairs[size_t(rng.range(0, k))]);
  for (int j = 0; j < b.count; j++) {
    b.term[j] = pairs[size_t(j)] & 7;
    b.power[j] = pairs[size_t(j)] >> 3;
  }
  for (int t = 0; t < kTerms; t++) b.term_cfg[t] = uint32_t(rng.range(0, 3)) << 1 | uint32_t(rng.range(0, 3)) << 3;
  return b;
}

uint32_t basis_word(const Basis& b, int j) { return uint32_t(b.term[j]) | uint32_t(b.power[j]) << 3; }

// entries from ENG_NUM_BASIS on are never converted and hold any word
void random_tail(HldRng& rng, const Basis& b, Vector* v) {
  for (int k = 2 * b.count; k < kWords; k++) (*v)[size_t(k)] = sext24(rng.u32());
}

Vector scaled(const Vector& v, const Basis& b, int64_t scale) {
  Vector s = v;
  for (int k = 0; k < 2 * b.count; k++)
    s[size_t(k)] = int32_t(std::max(-kStoreMax - 1, std::min(kStoreMax, int64_t(v[size_t(k)]) * scale / 1024)));
  return s;
}

Vector good_vector(HldRng& rng, const Basis& b) {
  Vector v{};
  random_tail(rng, b, &v);
  const int style = rng.range(0, 2);
  for (int k = 0; k < 2 * b.count; k++) {
    int limit = style == 0 ? 3000 : rng.range(1, 1 << rng.range(4, 22));
    v[size_t(k)] = rng.range(-limit, limit);
  }
  if (style == 0) v[0] = 65536;
  while (overflow(v, b).entries)
    for (int k = 0; k < 2 * b.count; k++) v[size_t(k)] /= 2;

  // the last style is grown to just inside the range
  if (style == 2) {
    int64_t low = 1024, high = 1024 * 4096;
    while (high - low > 1) {
      int64_t mid = (low + high) / 2;
      (overflow(scaled(v, b, mid), b).entries ? high : low) = mid;
    }
    Vector grown = scaled(v, b, low);
    if (!overflow(grown, b).entries) v = grown;
  }
  return v;
}

// One entry is set so that alone it first leaves the range in a chosen bin,
// the others stay small. A second such entry is added at times. An early
// fault, in the lowest bin that an entry of the lowest power can reach, is
// drawn more often than its share, because its conversion ends within a few
// clocks of its start.
void place_fault(HldRng& rng, const Basis& b, Vector* v) {
  int j = rng.range(0, b.count - 1);
  const bool early = rng.chance(0.35);
  if (early) {
    std::vector<int> lowest;
    for (int k = 0; k < b.count; k++) {
      if (!lowest.empty() && b.power[k] > b.power[lowest[0]]) continue;
      if (!lowest.empty() && b.power[k] < b.power[lowest[0]]) lowest.clear();
      lowest.push_back(k);
    }
    j = lowest[size_t(rng.range(0, int(lowest.size()) - 1))];
  }
  const int part = rng.range(0, 1), power = b.power[j];
  const bool negative = rng.chance(0.5);
  const int64_t limit = negative ? (int64_t(1) << 32) + 16385 : (int64_t(1) << 32) - 16384;
  auto threshold = [&](int bin) {
    int64_t r = rpow(bin, power);
    return r ? (limit + r - 1) / r : std::numeric_limits<int64_t>::max();
  };
  std::vector<int> bins;
  for (int i = 0; i < kBins; i++)
    if (threshold(i) <= kStoreMax && (i == 0 || threshold(i) < threshold(i - 1))) bins.push_back(i);
  int bin = early ? bins[0] : bins[size_t(rng.range(0, int(bins.size()) - 1))];
  int64_t low = threshold(bin), high = bin ? std::min(threshold(bin - 1) - 1, kStoreMax) : kStoreMax;
  int64_t magnitude = low + int64_t(rng.u32() % uint32_t(high - low + 1));
  (*v)[size_t(2 * j + part)] = int32_t(negative ? -magnitude : magnitude);
}

Vector faulting_vector(HldRng& rng, const Basis& b) {
  Vector v{};
  random_tail(rng, b, &v);
  do {
    for (int k = 0; k < 2 * b.count; k++) v[size_t(k)] = rng.range(-48, 48);
    place_fault(rng, b, &v);
    if (rng.chance(0.25)) place_fault(rng, b, &v);
  } while (!overflow(v, b).entries);
  return v;
}

// ============================================================================
// Probe
// ============================================================================
struct SlotRecord {
  int64_t start = 0;
  uint32_t length = 0;
  int epoch = 0;
  int index = 0;
};

struct Conversion {
  int path = 0;
  int slot = 0;
  int64_t start = 0;
  int64_t end = -1;
  Vector vector{};
  Overflow fault;
  bool long_slot = false;
  bool cut = false;
  int64_t cut_clock = -1;
  int model_outcome = -1;
  uint32_t model_status = 0;
  int outcome = -1;
  int64_t outcome_clock = -1;
  bool whole = false;
  bool good() const { return fault.entries == 0; }
};

struct WindowRead {
  int word = 0;
  int64_t sampled = 0;
  int64_t answered = 0;
  uint32_t data = 0;
  int verify = -1;
};

struct PathState {
  bool active = false;
  uint32_t period = 4;
  uint32_t phase = 0;
  uint32_t deadline = 4;
  uint32_t mode = HLD_MODE_OFF;
  uint32_t mode_target = HLD_MODE_OFF;
  Vector store{};
  Vector store_target{};
  int store_writes = 0;
  bool loaded = false;
  int rest = 0;
};

enum WriteKind { kWriteSlotLen, kWriteStore, kWriteMode, kWriteCtrl };
enum ReadKind { kReadWindow, kReadJobStatus, kReadEngStatus };

struct WriteRequest {
  uint32_t addr = 0;
  uint32_t data = 0;
  int kind = kWriteStore;
  int path = 0;
  int word = 0;
  int64_t start = 0;
  bool fixed = false;
};

struct ReadRequest {
  uint32_t addr = 0;
  int kind = kReadWindow;
  int conversion = -1;
  int verify = -1;
  int64_t start = 0;
};

struct Epoch {
  int64_t from;
  std::vector<int> vectors;
};

class Probe {
 public:
  explicit Probe(HldEnv& env) : env_(env), rng_(env.seed * 2654435761u + 977) {}
  void run();

 private:
  // set-up
  void plan();
  void setup();
  void drive_traffic();

  // clocking
  void step();
  void collect();
  void slot_start(int64_t start);
  void end_conversion(int index, int64_t clock);
  void begin_conversion(int path, int64_t clock, bool ended_here);
  void plan_length();
  void plan_paths();
  void plan_reads();
  void plan_reset(int index);
  void feed();
  bool finished();
  void check_model_window();

  // stimulus
  uint32_t random_length();
  uint32_t idle_length();
  int releasing_path(int index) const;
  void write(const WriteRequest& request, bool first = false);
  Vector new_vector(bool good);
  void mode_write(int path, uint32_t mode, int64_t at, bool first = false);
  void enter_adapt(int path, int64_t at);
  void at(int64_t clock, std::function<void()> action);
  uint32_t model_read(uint32_t addr) const { return env_.engine_ref()->reg_read(addr).data; }
  int effective_mode(int path) const;

  // checks
  std::vector<Epoch> vector_epochs() const;
  void check_outcome(int index, uint32_t data, int64_t sampled);
  void check_reads();
  void check_status_reads();
  std::string conversion_text(int index) const;
  std::string slot_text(int64_t clock) const;

  HldEnv& env_;
  HldRng rng_;
  Basis basis_;
  uint32_t long_len_ = 0;
  int64_t budget_ = 0;
  bool reset_planned_ = false;
  bool reset_done_ = false;
  PathState paths_[kPaths];
  uint32_t base_period_ = 4;
  std::vector<HldIq> record_;

  // slots and engine resets
  std::vector<SlotRecord> slots_;
  int64_t next_start_ = -1;
  int epoch_ = 0;
  bool in_reset_ = false;
  std::vector<int64_t> resets_;
  std::vector<HldAxiOpPtr> length_ops_;
  size_t length_applied_ = 0;
  uint32_t length_value_ = 180000;
  HldAxiOpPtr reset_op_, release_op_;
  bool slot_clock_reported_ = false;
  bool winding_ = false;

  // conversions and window
  std::vector<Conversion> conversions_;
  int active_ = -1;
  std::vector<WindowRead> reads_;
  std::vector<std::pair<int64_t, uint32_t>> status_reads_;
  int64_t dense_until_ = 0;
  int64_t next_read_ = 0;
  int gap_style_ = 0;
  std::vector<int> order_;

  // transactions
  std::deque<WriteRequest> writes_;
  HldAxiOpPtr write_op_;
  WriteRequest write_now_;
  std::deque<ReadRequest> control_, verify_;
  HldAxiOpPtr read_op_;
  ReadRequest read_now_;
  std::vector<std::pair<int64_t, std::function<void()>>> actions_;
  int planner_errors_ = 0;
};

// ----------------------------------------------------------------------------
// Plan and set-up
// ----------------------------------------------------------------------------
// Every path that takes part has a period of one or two base periods and a
// phase of its own modulo the base period, so a slot holds at most one
// release and each job is dispatched in its release slot (section 6.1). A
// base period of at least three slots lets every starting-vector job complete
// before the next release of its path.
void Probe::plan() {
  basis_ = make_basis(rng_);
  long_len_ = hld_work_slot(basis_.count);
  budget_ = 600000 + int64_t(rng_.range(0, 200000));
  reset_planned_ = rng_.chance(0.4);

  int active = rng_.range(1, kPaths);
  base_period_ = uint32_t(rng_.range(std::max(3, active), 6));
  std::vector<int> order = {0, 1, 2, 3};
  for (int k = 3; k > 0; k--) std::swap(order[size_t(k)], order[size_t(rng_.range(0, k))]);
  std::vector<uint32_t> residues;
  for (uint32_t r = 0; r < base_period_; r++) residues.push_back(r);
  for (size_t k = residues.size() - 1; k > 0; k--) std::swap(residues[k], residues[size_t(rng_.range(0, int(k)))]);

  int adapt = rng_.range(1, active);
  for (int k = 0; k < kPaths; k++) {
    PathState& ps = paths_[order[size_t(k)]];
    ps.store = ps.store_target = new_vector(rng_.chance(0.4));
    if (k >= active) {
      ps.period = 4;
      ps.deadline = 4;
      ps.phase = uint32_t(order[size_t(k)]);
      continue;
    }
    ps.active = true;
    ps.period = base_period_ * uint32_t(rng_.range(1, 2));
    ps.phase = residues[size_t(k)] + base_period_ * uint32_t(rng_.range(0, 1));
    ps.deadline = uint32_t(rng_.range(2, int(ps.period)));
    ps.mode = ps.mode_target = k < adapt ? HLD_MODE_ADAPT : (rng_.chance(0.5) ? HLD_MODE_MONITOR : HLD_MODE_OFF);
    ps.rest = rng_.range(1, 6);
  }
}

void Probe::drive_traffic() {
  for (int p = 0; p < kPaths; p++) {
    auto record = std::make_shared<std::vector<HldIq>>(record_);
    auto next = std::make_shared<size_t>(size_t(p) * 997);
    env_.tx[p].source = [record, next]() { return (*record)[(*next)++ % record->size()]; };
    env_.tx[p].enabled = true;
    env_.tx[p].gap = 0.0;
    env_.dac[p].ready = 1.0;
    env_.dac[p].stalled = false;
    env_.mark_unhealthy(p);
  }
}

void Probe::setup() {
  record_ = hld_tb_multitone(env_.seed * 7919 + 5, 8192, 368.64e6, 36e6, 8000.0);
  env_.obs.setup(true, 60.0);
  drive_traffic();

  env_.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  length_value_ = random_length();
  env_.wr_ok(HLD_ENG_SLOT_LEN, length_value_);
  env_.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(basis_.count));
  // a limit of 0 never quarantines (section 5.6)
  env_.wr_ok(HLD_ENG_FAULT_LIMIT, 0);
  for (int j = 0; j < basis_.count; j++) env_.wr_ok(HLD_ENG_BASIS(j), basis_word(basis_, j));
  for (int t = 0; t < kTerms; t++) env_.wr_ok(HLD_ENG_TERM_CFG(t), basis_.term_cfg[t]);
  for (int p = 0; p < kPaths; p++) {
    const PathState& ps = paths_[p];
    env_.wr_ok(HLD_JOB_PERIOD(p), ps.period);
    env_.wr_ok(HLD_JOB_DEADLINE(p), ps.deadline);
    env_.wr_ok(HLD_JOB_PHASE(p), ps.phase);
    for (int k = 0; k < kWords; k++)
      env_.wr_ok(HLD_COEF_STORE(p, k / 2) + 4u * uint32_t(k & 1), uint32_t(ps.store[size_t(k)]) & 0xFFFFFFu);
    env_.wr_ok(HLD_MODE(p), ps.mode);
  }
  env_.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);

  auto release = env_.post_write(HLD_CTRL, 0, 0, true);
  while (release->perform < 0) env_.tick();
  slot_start(release->perform + 1);
}

// ----------------------------------------------------------------------------
// Stimulus helpers
// ----------------------------------------------------------------------------
// below the minimum, short, medium and long enough for the model's outcome
uint32_t Probe::random_length() {
  static const uint32_t kBelow[] = {0, 1, 8, 34, 63};
  int pick = rng_.range(0, 99);
  if (pick < 8) return kBelow[rng_.range(0, 4)];
  if (pick < 45) return uint32_t(rng_.range(64, 600));
  if (pick < 65) return uint32_t(rng_.range(600, 6000));
  if (pick < 85) {
    double u = double(rng_.u32()) / 4294967296.0;
    return uint32_t(std::exp(std::log(6000.0) + u * (std::log(double(long_len_ - 1)) - std::log(6000.0))));
  }
  return long_len_ + uint32_t(rng_.range(0, 20000));
}

// a slot that solves nothing is mostly short, at times long enough for a
// MONITOR capture
uint32_t Probe::idle_length() {
  int pick = rng_.range(0, 99);
  if (pick < 80) return pick < 8 ? uint32_t(rng_.range(0, 63)) : uint32_t(rng_.range(64, 3000));
  if (pick < 95) return uint32_t(rng_.range(3000, 30000));
  return long_len_ + uint32_t(rng_.range(0, 20000));
}

int Probe::releasing_path(int index) const {
  for (int p = 0; p < kPaths; p++) {
    const PathState& ps = paths_[p];
    if (ps.active && uint32_t(index) >= ps.phase && (uint32_t(index) - ps.phase) % ps.period == 0) return p;
  }
  return -1;
}

int Probe::effective_mode(int path) const {
  uint32_t status = 0;
  env_.path_ref(path)->reg_read(hld_offset(HLD_PATH_STATUS(0)), &status);
  return int((status >> HLD_PATH_STATUS_MODE_SHIFT) & 3);
}

void Probe::at(int64_t clock, std::function<void()> action) { actions_.push_back({clock, std::move(action)}); }

void Probe::write(const WriteRequest& request, bool first) {
  if (request.kind == kWriteStore) paths_[request.path].store_writes++;
  if (first) writes_.push_front(request);
  else writes_.push_back(request);
}

// the testbench's conversion and the model's must agree on every vector
Vector Probe::new_vector(bool good) {
  Vector v = good ? good_vector(rng_, basis_) : faulting_vector(rng_, basis_);
  if ((overflow(v, basis_).entries == 0) != model_converts(v, basis_)) {
    env_.fail("the model and the testbench disagree whether a starting vector faults");
    planner_errors_++;
  }
  return v;
}

void Probe::mode_write(int path, uint32_t mode, int64_t when, bool first) {
  paths_[path].mode_target = mode;
  at(when, [this, path, mode, first]() {
    if (winding_ && mode != HLD_MODE_OFF) return;
    WriteRequest w;
    w.addr = HLD_MODE(path);
    w.data = mode;
    w.kind = kWriteMode;
    w.path = path;
    write(w, first);
  });
}

// A new starting vector, whole or in part, then the change to ADAPT
void Probe::enter_adapt(int path, int64_t when) {
  PathState& ps = paths_[path];
  Vector next = new_vector(rng_.chance(0.4));
  if (rng_.chance(0.3)) {
    // keep some entries of the old vector
    for (int j = 0; j < kHldEngMaxBasis; j++)
      if (rng_.chance(0.5)) {
        next[size_t(2 * j)] = ps.store_target[size_t(2 * j)];
        next[size_t(2 * j + 1)] = ps.store_target[size_t(2 * j + 1)];
      }
  }
  ps.store_target = next;
  ps.mode_target = HLD_MODE_ADAPT;
  at(when, [this, path, next]() {
    if (winding_) return;
    PathState& ps = paths_[path];
    std::vector<int> words;
    for (int k = 0; k < kWords; k++)
      if (next[size_t(k)] != ps.store[size_t(k)] || rng_.chance(0.1)) words.push_back(k);
    for (size_t k = words.size(); k > 1; k--) std::swap(words[k - 1], words[size_t(rng_.range(0, int(k) - 1))]);
    for (int k : words) {
      WriteRequest w;
      w.addr = HLD_COEF_STORE(path, k / 2) + 4u * uint32_t(k & 1);
      w.data = uint32_t(next[size_t(k)]) & 0xFFFFFFu;
      w.kind = kWriteStore;
      w.path = path;
      w.word = k;
      write(w);
    }
    WriteRequest w;
    w.addr = HLD_MODE(path);
    w.data = HLD_MODE_ADAPT;
    w.kind = kWriteMode;
    w.path = path;
    write(w);
  });
}

// ----------------------------------------------------------------------------
// Clocking
// ----------------------------------------------------------------------------
void Probe::collect() {
  const int64_t now = env_.now();
  if (write_op_ && write_op_->state == HldAxiOp::DONE) {
    const WriteRequest& w = write_now_;
    if (w.kind == kWriteStore) {
      PathState& ps = paths_[w.path];
      ps.store_writes--;
      if (write_op_->resp == HLD_RESP_OKAY) ps.store[size_t(w.word)] = sext24(w.data);
    }
    if (w.kind == kWriteMode) paths_[w.path].mode = w.data;
    write_op_.reset();
  }

  // engine reset, held from the clock after the write of 1
  if (reset_op_ && reset_op_->perform >= 0 && now == reset_op_->perform + 1) {
    in_reset_ = true;
    resets_.push_back(now);
    if (active_ >= 0) {
      conversions_[size_t(active_)].cut = true;
      conversions_[size_t(active_)].cut_clock = now;
      active_ = -1;
    }
    for (PathState& ps : paths_) ps.loaded = false;
    reset_op_.reset();
  }
  if (release_op_ && release_op_->perform >= 0 && now == release_op_->perform + 1) {
    in_reset_ = false;
    epoch_++;
    release_op_.reset();
    slot_start(now);
  }

  if (read_op_ && read_op_->state == HldAxiOp::DONE) {
    const ReadRequest& r = read_now_;
    const int64_t sampled = read_op_->ar_hs + 1;
    if (read_op_->resp == HLD_RESP_OKAY) {
      if (r.kind == kReadWindow) {
        WindowRead w;
        w.word = int((r.addr - HLD_SOLVE_WINDOW(0)) / 4);
        w.sampled = sampled;
        w.answered = read_op_->resp_clock;
        w.data = read_op_->rdata;
        w.verify = r.verify;
        reads_.push_back(w);
      } else if (r.kind == kReadJobStatus) {
        check_outcome(r.conversion, read_op_->rdata, sampled);
      } else {
        status_reads_.push_back({sampled, read_op_->rdata});
      }
    }
    read_op_.reset();
  }
}

void Probe::step() {
  collect();
  const int64_t now = env_.now();
  if (!in_reset_ && now == next_start_) slot_start(now);

  // the model's slot count must follow the lengths written
  if (!in_reset_ && !slots_.empty() && !slot_clock_reported_) {
    int64_t model = env_.engine_ref()->clock_in_slot();
    if (model != now - slots_.back().start) {
      env_.fail("slot tracking: clock " + num(now) + " is clock " + num(now - slots_.back().start) +
                " of the slot by the ENG_SLOT_LEN writes, clock " + num(model) + " by the model");
      slot_clock_reported_ = true;
    }
  }

  for (size_t k = 0; k < actions_.size();) {
    if (actions_[k].first > now) {
      k++;
      continue;
    }
    auto action = std::move(actions_[k].second);
    actions_.erase(actions_.begin() + long(k));
    action();
  }
  feed();
}

void Probe::feed() {
  const int64_t now = env_.now();
  if (!write_op_ && !writes_.empty()) {
    write_now_ = writes_.front();
    writes_.pop_front();
    write_op_ = env_.post_write(write_now_.addr, write_now_.data, write_now_.start, write_now_.fixed);
    if (write_now_.kind == kWriteSlotLen) length_ops_.push_back(write_op_);
    if (write_now_.kind == kWriteCtrl) (write_now_.data ? reset_op_ : release_op_) = write_op_;
  }

  if (read_op_) return;
  if (!control_.empty() && now >= control_.front().start) {
    read_now_ = control_.front();
    control_.pop_front();
  } else if (!verify_.empty()) {
    read_now_ = verify_.front();
    verify_.pop_front();
  } else if (!winding_ && now >= next_read_) {
    if (order_.empty()) {
      int words = rng_.chance(0.3) ? 2 * basis_.count : kWords;
      for (int k = 0; k < words; k++) order_.push_back(k);
      for (size_t k = order_.size(); k > 1; k--) std::swap(order_[k - 1], order_[size_t(rng_.range(0, int(k) - 1))]);
    }
    read_now_ = ReadRequest();
    read_now_.addr = HLD_SOLVE_WINDOW(0) + 4u * uint32_t(order_.back());
    order_.pop_back();
    int64_t gap = now < dense_until_ ? 0 : gap_style_ == 0 ? rng_.range(0, 300) : rng_.range(300, 6000);
    next_read_ = now + gap;
  } else {
    return;
  }
  read_op_ = env_.post_read(read_now_.addr, 0, true);
  read_op_->own_check = true;
}

// ----------------------------------------------------------------------------
// Slot boundaries
// ----------------------------------------------------------------------------
void Probe::slot_start(int64_t start) {
  while (length_applied_ < length_ops_.size() && length_ops_[length_applied_]->perform >= 0 &&
         length_ops_[length_applied_]->perform < start) {
    length_value_ = length_ops_[length_applied_]->data & 0xFFFFFu;
    length_applied_++;
  }
  SlotRecord slot;
  slot.start = start;
  slot.length = std::max(kSlotMin, length_value_);
  slot.epoch = epoch_;
  slot.index = slots_.empty() || slots_.back().epoch != epoch_ ? 0 : slots_.back().index + 1;
  slots_.push_back(slot);
  next_start_ = start + slot.length;

  const bool ended_here = active_ >= 0;
  if (ended_here) end_conversion(active_, start);
  active_ = -1;
  uint32_t status = model_read(HLD_ENG_STATUS);
  if ((status >> 5) & 1) begin_conversion(int((status >> 3) & 3), start, ended_here);
  check_model_window();

  plan_length();
  plan_paths();
  plan_reads();
}

// The model gives no clocks to the solve slot and ends the job at its end.
void Probe::end_conversion(int index, int64_t clock) {
  Conversion& c = conversions_[size_t(index)];
  c.end = clock;
  c.model_status = model_read(HLD_JOB_STATUS(c.path));
  c.model_outcome = int(c.model_status & 0xF);
  int expected = c.good() ? kHldOutCommitted : kHldOutConversion;
  if (c.model_outcome != expected)
    env_.fail("conversion " + num(index) + ": the model ends it with outcome " + num(c.model_outcome) + ", " +
              num(expected) + " expected for a " + fault_text(c.fault) + " vector");
  if (c.model_outcome == kHldOutCommitted) paths_[c.path].loaded = true;

  ReadRequest r;
  r.start = clock + kStatusLag;
  r.conversion = index;
  r.kind = kReadJobStatus;
  r.addr = HLD_JOB_STATUS(c.path);
  control_.push_back(r);
  r.kind = kReadEngStatus;
  r.addr = HLD_ENG_STATUS;
  control_.push_back(r);

  std::vector<int> words;
  for (int k = 0; k < 2 * basis_.count; k++) words.push_back(k);
  for (size_t k = words.size(); k > 1; k--) std::swap(words[k - 1], words[size_t(rng_.range(0, int(k) - 1))]);
  for (int k : words) {
    ReadRequest v;
    v.addr = HLD_SOLVE_WINDOW(0) + 4u * uint32_t(k);
    v.verify = index;
    verify_.push_back(v);
  }
}

void Probe::begin_conversion(int path, int64_t clock, bool ended_here) {
  PathState& ps = paths_[path];
  Conversion c;
  c.path = path;
  c.slot = int(slots_.size()) - 1;
  c.start = clock;
  c.vector = ps.store;
  c.fault = overflow(ps.store, basis_);
  c.long_slot = slots_.back().length >= long_len_;
  const int index = int(conversions_.size());
  if (c.good() != model_converts(c.vector, basis_))
    env_.fail("conversion " + num(index) + ": the model and the testbench disagree whether the vector faults");
  if (ps.loaded || ps.store_writes) {
    env_.fail("planner: path " + num(path) + " solves in slot " + num(c.slot) +
              (ps.loaded ? " after its starting vector" : " with store writes in flight"));
    planner_errors_++;
  }
  if (c.good() && !c.long_slot) {
    env_.fail("planner: good starting vector of path " + num(path) + " in a solve slot of " +
              num(slots_.back().length) + " clocks");
    planner_errors_++;
  }
  conversions_.push_back(c);
  active_ = index;

  // a good path leaves ADAPT before its next release, so it never refreshes
  if (c.good() && !winding_) {
    int64_t spread = std::max<int64_t>(2, std::min<int64_t>(2000, (next_start_ - clock) / 2));
    mode_write(path, rng_.chance(0.5) ? HLD_MODE_MONITOR : HLD_MODE_OFF, clock + rng_.range(1, int(spread)), true);
  }
  if (c.good() && reset_planned_ && !reset_done_ && !ended_here && rng_.chance(0.5)) plan_reset(index);
}

// Engine reset while a good starting vector is copied into the solve window.
// The clock lies in the first 2N + 60 clocks of the solve slot, where the
// copy starts. The model leaves the window open between both vectors.
void Probe::plan_reset(int index) {
  const Conversion& c = conversions_[size_t(index)];
  const int64_t first = c.start + rng_.range(6, 2 * basis_.count + 60);
  WriteRequest set;
  set.addr = HLD_CTRL;
  set.data = HLD_CTRL_ENGINE_RESET;
  set.kind = kWriteCtrl;
  set.start = first - 2;
  set.fixed = true;
  write(set, true);
  WriteRequest clear = set;
  clear.data = 0;
  clear.start = first + rng_.range(2, 200);
  write(clear, false);
  reset_done_ = true;
  env_.note("engine reset planned from clock " + num(first) + ", clock " + num(first - c.start) +
            " of the solve slot of conversion " + num(index));
}

void Probe::plan_length() {
  const SlotRecord& slot = slots_.back();
  int q = releasing_path(slot.index);
  bool adapt = false, must = false;
  if (q >= 0) {
    const PathState& ps = paths_[q];
    adapt = ps.mode_target == HLD_MODE_ADAPT || ps.mode == HLD_MODE_ADAPT || effective_mode(q) == HLD_MODE_ADAPT;
    bool good = !overflow(ps.store, basis_).entries || !overflow(ps.store_target, basis_).entries;
    must = adapt && (good || ps.loaded);
  }
  uint32_t length = must ? long_len_ + uint32_t(rng_.range(0, 4000))
                    : winding_ ? uint32_t(rng_.range(64, 3000)) : adapt ? random_length() : idle_length();
  WriteRequest w;
  w.addr = HLD_ENG_SLOT_LEN;
  w.data = length;
  w.kind = kWriteSlotLen;
  w.start = env_.now();
  w.fixed = true;
  write(w, true);
}

void Probe::plan_paths() {
  const SlotRecord& slot = slots_.back();
  if (!winding_ && env_.now() >= budget_) {
    winding_ = true;
    for (int p = 0; p < kPaths; p++)
      if (paths_[p].active) mode_write(p, HLD_MODE_OFF, env_.now());
  }
  for (int p = 0; p < kPaths; p++) {
    PathState& ps = paths_[p];
    if (!ps.active) continue;
    int mode = effective_mode(p);
    if (mode != HLD_MODE_ADAPT) ps.loaded = false;
    if (winding_) continue;
    int64_t when = slot.start + rng_.range(0, int(slot.length) - 1);
    bool idle = ps.store_writes == 0 && ps.mode == ps.mode_target;
    if (ps.mode_target == HLD_MODE_ADAPT) {
      if (idle && mode == HLD_MODE_ADAPT && overflow(ps.store, basis_).entries && rng_.chance(0.08)) {
        mode_write(p, rng_.chance(0.5) ? HLD_MODE_MONITOR : HLD_MODE_OFF, when);
      } else if (idle && mode == HLD_MODE_ADAPT && rng_.chance(0.03)) {
        // refused in ADAPT (section 5.7), which the harness checks against the model
        WriteRequest w;
        w.addr = HLD_COEF_STORE(p, 0);
        w.data = uint32_t(rng_.u32()) & 0xFFFFFFu;
        w.kind = kWriteStore;
        w.path = p;
        w.word = 0;
        at(when, [this, w]() { write(w); });
      }
      continue;
    }
    if (!idle || mode == HLD_MODE_ADAPT) continue;
    if (--ps.rest <= 0) {
      ps.rest = rng_.range(1, 6);
      enter_adapt(p, when);
    } else if (rng_.chance(0.15)) {
      mode_write(p, ps.mode_target == HLD_MODE_OFF ? HLD_MODE_MONITOR : HLD_MODE_OFF, when);
    }
  }
}

// Reads run back to back near the copy and the end of a conversion and at
// random bursts, and sparse otherwise.
void Probe::plan_reads() {
  const SlotRecord& slot = slots_.back();
  const bool converting = active_ >= 0;
  gap_style_ = rng_.chance(0.7) ? 0 : 1;
  if (converting || rng_.chance(0.3)) dense_until_ = slot.start + rng_.range(100, 600);
  if (converting) {
    int64_t tail = next_start_ - rng_.range(60, 300);
    int64_t until = next_start_ + rng_.range(60, 300);
    at(std::max(tail, slot.start), [this, until]() { dense_until_ = std::max(dense_until_, until); });
  }
  if (rng_.chance(0.3)) {
    int64_t burst = slot.start + rng_.range(0, int(slot.length) - 1);
    int64_t until = burst + rng_.range(50, 400);
    at(burst, [this, until]() { dense_until_ = std::max(dense_until_, until); });
  }
  next_read_ = std::min(next_read_, env_.now());
}

// At every slot start the model's window must be one of the vectors that the
// testbench allows now.
void Probe::check_model_window() {
  std::vector<Epoch> epochs = vector_epochs();
  if (epochs.empty()) return;
  const std::vector<int>& allowed = epochs.back().vectors;
  for (int k = 0; k < 2 * basis_.count; k++) {
    uint32_t word = model_read(HLD_SOLVE_WINDOW(0) + 4u * uint32_t(k));
    bool any = false;
    for (int v : allowed) any = any || v < 0 || uint32_t(conversions_[size_t(v)].vector[size_t(k)]) == word;
    if (!any) {
      env_.fail("model solve window word " + num(k) + " reads " + hld_hex(word) + " at the start of slot " +
                num(int64_t(slots_.size()) - 1) + ", outside the vectors the testbench allows");
      planner_errors_++;
      return;
    }
  }
}

bool Probe::finished() {
  if (!winding_) return false;
  if (active_ >= 0 || !writes_.empty() || write_op_ || read_op_ || !control_.empty() || !verify_.empty() || in_reset_)
    return false;
  for (int p = 0; p < kPaths; p++)
    if (effective_mode(p) != HLD_MODE_OFF) return false;
  return slots_.size() >= 3 && (conversions_.empty() || conversions_.back().end < slots_[slots_.size() - 2].start);
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// Solve window contents over time. During a solve slot that converts a
// starting vector each word is of the old or of the new vector (section 5.7).
// A conversion that ends, with or without a conversion fault, leaves the new
// vector alone. The specification does not say what an overrun or an engine
// reset leaves, so both vectors stay allowed then, word by word. -1 stands for
// the content after rst_n, which is not defined.
std::vector<Epoch> Probe::vector_epochs() const {
  std::vector<Epoch> epochs;
  std::vector<int> now = {-1};
  epochs.push_back({kEarliest, now});
  auto with = [](std::vector<int> set, int v) {
    if (std::find(set.begin(), set.end(), v) == set.end()) set.push_back(v);
    return set;
  };
  for (size_t k = 0; k < conversions_.size(); k++) {
    const Conversion& c = conversions_[k];
    epochs.push_back({c.start, with(now, int(k))});
    if (c.cut) {
      now = with(now, int(k));
      epochs.push_back({c.cut_clock, now});
    } else if (c.end >= 0) {
      bool ended = c.outcome == kHldOutCommitted || c.outcome == kHldOutConversion;
      now = ended ? std::vector<int>{int(k)} : with(now, int(k));
      epochs.push_back({c.end, now});
    }
  }
  return epochs;
}

std::string Probe::slot_text(int64_t clock) const {
  for (size_t k = slots_.size(); k-- > 0;)
    if (slots_[k].start <= clock)
      return "slot " + num(int64_t(k)) + " clock " + num(clock - slots_[k].start) + " (length " +
             num(slots_[k].length) + ")";
  return "before slot 0";
}

std::string Probe::conversion_text(int index) const {
  if (index < 0) return "content after rst_n";
  const Conversion& c = conversions_[size_t(index)];
  return "conversion " + num(index) + " of path " + num(c.path) + " in slot " + num(c.slot) + " (" +
         num(slots_[size_t(c.slot)].length) + " clocks), " + fault_text(c.fault) + ", outcome " + num(c.outcome) +
         (c.cut ? ", cut by an engine reset" : "");
}

// Section 6.7: with a solve slot that covers the work of a dispatch slot the
// outcome is the model's. A shorter slot may end the conversion as an overrun.
void Probe::check_outcome(int index, uint32_t data, int64_t sampled) {
  Conversion& c = conversions_[size_t(index)];
  c.outcome = int(data & 0xF);
  c.outcome_clock = sampled;
  std::vector<int> allowed = {c.model_outcome};
  if (!c.long_slot && !c.good()) allowed = {kHldOutConversion, kHldOutOverrun};
  bool ok = std::find(allowed.begin(), allowed.end(), c.outcome) != allowed.end();
  uint32_t model = model_read(HLD_JOB_STATUS(c.path));
  std::string text;
  for (int a : allowed) text += (text.empty() ? "" : " or ") + num(a);
  if (!ok)
    env_.fail("outcome: " + conversion_text(index) + " read back as JOB_STATUS " + hld_hex(data) + " in " +
              slot_text(sampled) + ", outcome " + text + " expected");
  uint32_t expected = model & 0xFFFFFFF0u;
  if ((data & ~0xFu) != expected)
    env_.fail("outcome: " + conversion_text(index) + " JOB_STATUS " + hld_hex(data) + ", " + hld_hex(expected) +
              " expected above the outcome");
}

// ENG_STATUS[7:6], path of the last solve, where a starting-vector conversion
// counts as a solve (section 5.6). It lags by up to three clocks and an engine
// reset returns it to 0.
void Probe::check_status_reads() {
  struct Mark {
    int64_t from;
    std::vector<int> paths;
  };
  std::vector<Mark> marks = {{kEarliest, {0}}};
  std::vector<int> now = {0};
  auto with = [](std::vector<int> set, int v) {
    if (std::find(set.begin(), set.end(), v) == set.end()) set.push_back(v);
    return set;
  };
  std::vector<std::pair<int64_t, int>> events;
  for (size_t k = 0; k < conversions_.size(); k++) {
    events.push_back({conversions_[k].start, int(k)});
    if (!conversions_[k].cut && conversions_[k].end >= 0) events.push_back({conversions_[k].end, int(k) + 1000});
  }
  for (int64_t r : resets_) events.push_back({r, -1});
  using Event = std::pair<int64_t, int>;
  std::stable_sort(events.begin(), events.end(), [](const Event& a, const Event& b) { return a.first < b.first; });
  for (auto& e : events) {
    if (e.second < 0) {
      now = {0};
    } else if (e.second < 1000) {
      marks.push_back({e.first, with(now, conversions_[size_t(e.second)].path)});
      continue;
    } else {
      const Conversion& c = conversions_[size_t(e.second - 1000)];
      bool ended = c.outcome == kHldOutCommitted || c.outcome == kHldOutConversion;
      now = ended ? std::vector<int>{c.path} : with(now, c.path);
    }
    marks.push_back({e.first, now});
  }
  int bad = 0;
  std::string first;
  for (auto& read : status_reads_) {
    std::vector<int> allowed;
    for (size_t k = 0; k < marks.size(); k++) {
      int64_t until = k + 1 < marks.size() ? marks[k + 1].from : std::numeric_limits<int64_t>::max();
      if (marks[k].from <= read.first && until > read.first - kStatusLag)
        for (int p : marks[k].paths) allowed = with(allowed, p);
    }
    int path = int((read.second >> 6) & 3);
    if (std::find(allowed.begin(), allowed.end(), path) != allowed.end()) continue;
    if (!bad++) first = "ENG_STATUS " + hld_hex(read.second) + " sampled in " + slot_text(read.first) + " names path " +
                        num(path);
  }
  env_.check(bad == 0, num(bad) + " of " + num(int64_t(status_reads_.size())) +
                           " ENG_STATUS reads name a path other than the last solve, the first " + first);
}

// Each defined word of every read is of one of the vectors allowed in the
// clocks from its sampling to its answer.
void Probe::check_reads() {
  std::vector<Epoch> epochs = vector_epochs();
  int bad = 0, checked = 0;
  std::vector<int> whole_bad(conversions_.size(), 0), whole_reads(conversions_.size(), 0);
  for (const WindowRead& read : reads_) {
    if (read.word >= 2 * basis_.count) continue;
    std::vector<int> allowed;
    for (size_t k = 0; k < epochs.size(); k++) {
      int64_t until = k + 1 < epochs.size() ? epochs[k + 1].from : std::numeric_limits<int64_t>::max();
      if (epochs[k].from > read.answered || until <= read.sampled) continue;
      for (int v : epochs[k].vectors)
        if (std::find(allowed.begin(), allowed.end(), v) == allowed.end()) allowed.push_back(v);
    }
    bool ok = false;
    for (int v : allowed) ok = ok || v < 0 || uint32_t(conversions_[size_t(v)].vector[size_t(read.word)]) == read.data;
    checked++;
    if (read.verify >= 0) {
      whole_reads[size_t(read.verify)]++;
      if (allowed != std::vector<int>{read.verify} || !ok) whole_bad[size_t(read.verify)]++;
    }
    if (ok) continue;
    if (bad++ < 4) {
      std::string expected;
      for (int v : allowed)
        expected += "\n        " + hld_hex(uint32_t(conversions_[size_t(v)].vector[size_t(read.word)])) + " of " +
                    conversion_text(v);
      env_.fail("solve window word " + num(read.word) + " (CN[" + num(read.word / 2) + "]" +
                (read.word & 1 ? ".im" : ".re") + ") sampled in " + slot_text(read.sampled) + ", answered in clock " +
                num(read.answered - read.sampled) + " after, read " + hld_hex(read.data) + ", expected" + expected);
    }
  }
  env_.check(bad == 0, num(bad) + " of " + num(checked) + " defined solve window words of neither allowed vector");

  int ended = 0, whole = 0;
  for (size_t k = 0; k < conversions_.size(); k++) {
    Conversion& c = conversions_[k];
    if (c.cut || c.end < 0) continue;
    env_.check(c.outcome >= 0, "outcome of " + conversion_text(int(k)) + " not read");
    if (c.outcome == kHldOutCommitted || c.outcome == kHldOutConversion) {
      ended++;
      c.whole = whole_reads[k] == 2 * basis_.count && whole_bad[k] == 0;
      if (c.whole) whole++;
    }
  }
  env_.note("window: " + num(checked) + " defined words read, " + num(ended) + " conversions ended, " + num(whole) +
            " of them read whole with no other vector allowed");
  env_.check(ended == 0 || whole > 0, "no ended conversion was read back whole");
}

void Probe::run() {
  plan();
  setup();
  while (!finished()) {
    env_.tick();
    step();
  }
  check_reads();
  check_status_reads();

  // JOB_STATUS of a conversion holds from 3 clocks after its solve slot up
  // to the next release of its path, which the base period puts two slots on
  for (size_t k = 0; k < conversions_.size(); k++) {
    const Conversion& c = conversions_[k];
    if (c.cut || c.outcome_clock < 0) continue;
    size_t next = size_t(c.slot) + 2;
    int64_t limit = next < slots_.size() ? slots_[next].start + 2 : std::numeric_limits<int64_t>::max();
    env_.check(c.outcome_clock >= c.end + kStatusLag && c.outcome_clock < limit,
               "outcome of " + conversion_text(int(k)) + " sampled in " + slot_text(c.outcome_clock) +
                   ", outside the clocks in which it holds");
  }

  int good = 0, faulting = 0, short_slots = 0, overruns = 0, cut = 0;
  for (const Conversion& c : conversions_) {
    (c.good() ? good : faulting)++;
    if (!c.long_slot) short_slots++;
    if (c.outcome == kHldOutOverrun) overruns++;
    if (c.cut) cut++;
  }
  std::string paths;
  for (int p = 0; p < kPaths; p++)
    if (paths_[p].active)
      paths += " " + num(p) + ":" + num(paths_[p].period) + "/" + num(paths_[p].phase) + "/" + num(paths_[p].deadline);
  env_.note("basis " + num(basis_.count) + (basis_.recommended ? " (section 6.9)" : " (random)") + ", long slot " +
            num(long_len_) + ", paths period/phase/deadline" + paths + ", " + num(int64_t(slots_.size())) + " slots");
  env_.note("conversions: " + num(good) + " good, " + num(faulting) + " faulting, " + num(short_slots) +
            " in slots shorter than the long slot, " + num(overruns) + " overruns, " + num(cut) + " cut by a reset");
  for (size_t k = 0; k < conversions_.size() && k < 40; k++) env_.note(conversion_text(int(k)));
  env_.check(!conversions_.empty(), "no starting vector was converted");
  env_.check(planner_errors_ == 0, num(planner_errors_) + " stimulus planning errors");

  for (int p = 0; p < kPaths; p++) env_.tx[p].enabled = false;
  env_.run(400);
}

void test_eng_start_fault_random(HldEnv& env) {
  if (!env.engine_model() || !env.obs.available()) {
    env.fail("the engine model or the PA model is not built into this testbench");
    return;
  }
  Probe probe(env);
  probe.run();
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_conv_probe_tests(std::vector<HldTestInfo>* list) {
  list->push_back({"eng_start_fault_random", test_eng_start_fault_random, true, false, {1, 2, 28, 50, 53}, 4000000});
}
