// ============================================================================
// hld_tb_meet_tests.cpp : register meetings at their deciding clocks
// ============================================================================

#include <algorithm>
#include <cmath>
#include <memory>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_engine_ref.h"
#include "hld_tb_solve_watch.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const double kFsIn = 368.64e6;
const int kRecordLen = 8192;

// slot clocks of the boundary steps and the capture start
const int64_t kDispatchClock = 4;
const int64_t kCaptureClock = 5;
const int64_t kSelectClock = 6;

// The accumulation of one or two basis functions ends near clock 28,000 of the dispatch slot
const uint32_t kSlotOne = 29000;

std::string num(int64_t v) { return std::to_string(v); }

std::string path_name(int p) { return "path " + num(p); }

// ============================================================================
// Engine set-up
// ============================================================================
struct Meet {
  HldEnv& env;
  uint32_t slot_len = kSlotOne;
  int num_basis = 1;
  uint32_t settle = 256;
  uint32_t fault_limit = 4;
  uint32_t lambda = 0;
  uint32_t mode[kPaths] = {0, 0, 0, 0};
  uint32_t period[kPaths] = {4, 4, 4, 4};
  uint32_t deadline[kPaths] = {4, 4, 4, 4};
  uint32_t phase[kPaths] = {0, 1, 2, 3};
  uint32_t gain_ref[kPaths] = {0x8000, 0x8000, 0x8000, 0x8000};
  int64_t slot0 = 0;
  std::vector<HldIq> record;

  explicit Meet(HldEnv& e) : env(e) {}
  int64_t slot_start(int slot) const { return slot0 + int64_t(slot) * slot_len; }
};

bool engine_ready(HldEnv& env) {
  bool ok = true;
  if (!env.engine_model()) ok = env.check(false, "the engine model is not built into this testbench");
  if (!env.obs.available()) ok = env.check(false, "the PA model is not built into this testbench") && ok;
  return ok;
}

// term 0, powers 0 and 1
uint32_t basis_word(int j) { return uint32_t(j & 1) << 3; }

void drive_record(Meet& m, int p) {
  auto record = std::make_shared<std::vector<HldIq>>(m.record);
  auto next = std::make_shared<size_t>(0);
  m.env.tx[p].source = [record, next]() { return (*record)[(*next)++ % record->size()]; };
  m.env.tx[p].enabled = true;
  m.env.tx[p].gap = 0.0;
  m.env.dac[p].ready = 1.0;
  m.env.dac[p].stalled = false;
}

// configuration in the engine reset, slot 0 starts after its release
void start(Meet& m) {
  HldEnv& env = m.env;
  m.record = hld_tb_multitone(env.seed * 7919 + 1, kRecordLen, kFsIn, 36e6, 8000.0);
  env.obs.setup(false, 120.0);
  for (int p = 0; p < kPaths; p++) drive_record(m, p);

  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, m.slot_len);
  env.wr_ok(HLD_ENG_SETTLE, m.settle);
  env.wr_ok(HLD_ENG_NUM_BASIS, uint32_t(m.num_basis));
  env.wr_ok(HLD_ENG_LAMBDA, m.lambda);
  env.wr_ok(HLD_ENG_FAULT_LIMIT, m.fault_limit);
  for (int j = 0; j < 2; j++) env.wr_ok(HLD_ENG_BASIS(j), basis_word(j));
  for (int t = 0; t < 8; t++) env.wr_ok(HLD_ENG_TERM_CFG(t), 0);
  for (int p = 0; p < kPaths; p++) {
    env.wr_ok(HLD_JOB_PERIOD(p), m.period[p]);
    env.wr_ok(HLD_JOB_DEADLINE(p), m.deadline[p]);
    env.wr_ok(HLD_JOB_PHASE(p), m.phase[p]);
    env.wr_ok(HLD_GAIN_REF(p), m.gain_ref[p]);
    for (int j = 0; j < 2; j++) {
      env.wr_ok(HLD_COEF_STORE(p, j), j == 0 ? 65536 : 0);
      env.wr_ok(HLD_COEF_STORE(p, j) + 4, 0);
    }
    env.wr_ok(HLD_MODE(p), m.mode[p]);
  }
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  m.slot0 = release->perform + 1;
}

void run_to(Meet& m, int slot, int64_t offset) {
  int64_t target = m.slot_start(slot) + offset;
  if (target > m.env.now()) m.env.run(target - m.env.now());
}

// Write performed in clock aim, with both channels handshaken in the clock
// before. Returns the response.
uint32_t write_at(HldEnv& env, uint32_t addr, uint32_t data, int64_t aim, const std::string& tag) {
  if (aim - 20 > env.now()) env.run(aim - 20 - env.now());
  auto op = env.post_write(addr, data, aim - 1, true);
  env.wait(op, 40000);
  env.check(op->perform == aim, tag + ": write of " + hld_hex(data) + " to " + hld_hex(addr) + " performed " +
                                    num(op->perform - aim) + " clocks from its aim");
  return op->resp;
}

// Read sampled in clock aim. The scoreboard compares it with the model,
// and the value seen and the model's value are returned.
uint32_t read_at(HldEnv& env, uint32_t addr, int64_t aim, uint32_t* expected, const std::string& tag) {
  if (aim - 20 > env.now()) env.run(aim - 20 - env.now());
  auto op = env.post_read(addr, aim - 1, true);
  env.wait(op, 40000);
  env.check(op->ar_hs + 1 == aim && op->resp == HLD_RESP_OKAY,
            tag + ": read of " + hld_hex(addr) + " sampled " + num(op->ar_hs + 1 - aim) + " clocks from its aim, response " +
                num(op->resp));
  if (expected) *expected = op->exp_data;
  return op->rdata;
}

// Write performed in clock write_aim beside a read sampled in clock read_aim,
// both posted ahead. Returns the data read, with the model's in *expected.
uint32_t write_read_at(HldEnv& env, uint32_t waddr, uint32_t wdata, int64_t write_aim, uint32_t raddr, int64_t read_aim,
                       uint32_t* expected, const std::string& tag) {
  int64_t first = std::min(write_aim, read_aim);
  if (first - 20 > env.now()) env.run(first - 20 - env.now());
  auto w = env.post_write(waddr, wdata, write_aim - 1, true);
  auto r = env.post_read(raddr, read_aim - 1, true);
  env.wait(w, 40000);
  env.wait(r, 40000);
  env.check(w->perform == write_aim && w->resp == HLD_RESP_OKAY,
            tag + ": write of " + hld_hex(wdata) + " to " + hld_hex(waddr) + " performed " + num(w->perform - write_aim) +
                " clocks from its aim, response " + num(w->resp));
  env.check(r->ar_hs + 1 == read_aim && r->resp == HLD_RESP_OKAY,
            tag + ": read of " + hld_hex(raddr) + " sampled " + num(r->ar_hs + 1 - read_aim) + " clocks from its aim");
  if (expected) *expected = r->exp_data;
  return r->rdata;
}

// read compared by the scoreboard, returning the model's value
uint32_t rd_model(HldEnv& env, uint32_t addr, uint32_t* seen = nullptr) {
  auto op = env.post_read(addr);
  bool done = env.wait(op) && op->state == HldAxiOp::DONE;
  env.check(done && op->resp == HLD_RESP_OKAY, "read of " + hld_hex(addr) + " answered " + num(done ? op->resp : 0xFF));
  if (seen) *seen = op->rdata;
  return op->exp_data;
}

std::string response_name(uint32_t resp) {
  return resp == HLD_RESP_OKAY ? "OKAY" : resp == HLD_RESP_SLVERR ? "SLVERR" : num(resp);
}

// write performed in clock aim and answered OKAY
void write_okay_at(HldEnv& env, uint32_t addr, uint32_t data, int64_t aim, const std::string& tag) {
  uint32_t resp = write_at(env, addr, data, aim, tag);
  env.check(resp == HLD_RESP_OKAY, tag + ": answered " + response_name(resp));
}

// paths 0 to 2 with a period of three slots, one release in every slot
void rotate_three(Meet& m, uint32_t mode) {
  for (int p = 0; p < 3; p++) {
    m.mode[p] = mode;
    m.period[p] = 3;
    m.deadline[p] = 3;
    m.phase[p] = uint32_t(p);
  }
}

// one MONITOR path released in every second slot from slot 0
void start_monitor_pair(Meet& m, int p) {
  m.mode[p] = HLD_MODE_MONITOR;
  m.period[p] = 2;
  m.phase[p] = 0;
  start(m);
  m.env.mark_unhealthy(p);
}

// capture end e of a capture that starts at once: settling from clock 6,
// every observed beat valid, the path advancing in every clock
int64_t capture_end_clock(const Meet& m) { return kSelectClock + int64_t(m.settle) + 64 + 2047; }

void stop_traffic(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.dac[p].ready = 1.0;
  }
  env.run(400);
}

// ============================================================================
// ENG_SLOT_LEN written at the end of a slot
// ============================================================================
struct SlotLenCase {
  const char* name;
  // clock of the write from the first clock of the slot after the one that ends
  int64_t offset;
  uint32_t length;
};

void test_eng_slot_len_write(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  m.slot_len = 3000;
  start(m);

  // slot starts as the specification places them
  std::vector<int64_t> starts = {m.slot0};
  std::vector<uint32_t> lengths = {m.slot_len};
  auto extend = [&](size_t count) {
    while (starts.size() < count) {
      starts.push_back(starts.back() + lengths.back());
      lengths.push_back(lengths.back());
    }
  };
  const std::vector<SlotLenCase> cases = {{"clock before the last", -2, 2000},
                                          {"last clock", -1, 2600},
                                          {"clock 0 of the next slot", 0, 3400},
                                          {"last clock, back", -1, 3000}};
  size_t slot = 2;
  for (const SlotLenCase& c : cases) {
    extend(slot + 6);
    int64_t aim = starts[slot + 1] + c.offset;
    std::string tag = std::string("ENG_SLOT_LEN ") + num(c.length) + " in the " + c.name + " of slot " + num(int64_t(slot));
    write_okay_at(env, HLD_ENG_SLOT_LEN, c.length, aim, tag);

    // a write in slot t sets slot t + 1, a write in clock 0 of t + 1 sets t + 2
    size_t first = c.offset < 0 ? slot + 1 : slot + 2;
    for (size_t k = first; k < lengths.size(); k++) lengths[k] = c.length;
    starts.resize(first + 1);
    lengths.resize(first + 1);
    extend(slot + 6);

    // ENG_SLOT_INDEX on both sides of each boundary, beyond its three clocks of lag
    for (size_t k = slot + 1; k <= slot + 4; k++) {
      for (int64_t side : {-5, 5}) {
        // the write itself falls within the 5 clocks before the first boundary
        if (k == slot + 1 && side < 0) continue;
        uint32_t expected = 0;
        uint32_t seen = read_at(env, HLD_ENG_SLOT_INDEX, starts[k] + side, &expected, tag);
        uint32_t wanted = uint32_t(side < 0 ? k - 1 : k);
        env.check(seen == wanted, tag + ": ENG_SLOT_INDEX sampled " + num(side) + " clocks from the start of slot " +
                                      num(int64_t(k)) + " reads " + num(seen) + ", " + num(wanted) + " expected");
        env.check(expected == wanted, tag + ": the model's slot " + num(expected) + " differs from slot " + num(wanted) +
                                          " of the specification");
      }
    }
    slot += 5;
  }
  env.check(env.rd(HLD_ENG_SLOT_LEN) == cases.back().length, "ENG_SLOT_LEN does not read the last value written");
  stop_traffic(env);
}

// ============================================================================
// Slots shorter than 64 clocks
// ============================================================================
// A slot takes max(ENG_SLOT_LEN, 64) in its clock 0, and the register reads
// back the value written. Every value follows slots of 100 clocks, so the
// change of length shows, and each slot is read in its clock 3 and its last
// clock, where ENG_SLOT_INDEX has no lag left.
const uint32_t kSlotLenMin = 64;
const uint32_t kSpacerLen = 100;

struct ShortSlotCase {
  uint32_t length;
  // clock of the write from the first clock of the slot after the one written in
  int64_t offset;
};

// ENG_SLOT_INDEX reads posted ahead, each sampled in its own clock
struct IndexRead {
  int64_t aim;
  uint32_t wanted;
  HldAxiOpPtr op;
};

void check_index_reads(HldEnv& env, std::vector<IndexRead>* reads, const std::string& tag) {
  for (IndexRead& r : *reads) r.op = env.post_read(HLD_ENG_SLOT_INDEX, r.aim - 1, true);
  for (IndexRead& r : *reads) {
    env.wait(r.op, 40000);
    if (!env.check(r.op->ar_hs + 1 == r.aim && r.op->resp == HLD_RESP_OKAY,
                   tag + ": ENG_SLOT_INDEX read sampled " + num(r.op->ar_hs + 1 - r.aim) + " clocks from its aim"))
      continue;
    env.check(r.op->rdata == r.wanted, tag + ": ENG_SLOT_INDEX sampled in clock " + num(r.aim) + " reads " +
                                           num(r.op->rdata) + ", " + num(r.wanted) + " expected");
  }
}

void short_slot_lengths(HldEnv& env) {
  Meet m(env);
  m.slot_len = 3000;
  start(m);

  // slot starts by the rule of the specification
  std::vector<int64_t> starts = {m.slot0};
  std::vector<uint32_t> lengths = {m.slot_len};
  auto extend = [&](size_t count) {
    while (starts.size() < count) {
      starts.push_back(starts.back() + lengths.back());
      lengths.push_back(lengths.back());
    }
  };

  const std::vector<ShortSlotCase> values = {{0, -1}, {1, 0}, {34, -4}, {63, -1}, {64, 0}, {65, -3}};
  std::vector<ShortSlotCase> cases;
  for (const ShortSlotCase& c : values) {
    cases.push_back({kSpacerLen, -1});
    cases.push_back(c);
  }

  size_t slot = 1;
  for (const ShortSlotCase& c : cases) {
    extend(slot + 12);
    int64_t aim = starts[slot + 1] + c.offset;
    size_t written = c.offset < 0 ? slot : slot + 1;
    std::string tag = "ENG_SLOT_LEN " + num(c.length) + " written in clock " + num(aim - starts[written]) + " of slot " +
                      num(int64_t(written));
    uint32_t resp = write_at(env, HLD_ENG_SLOT_LEN, c.length, aim, tag);
    env.check(resp == HLD_RESP_OKAY, tag + ": answered " + response_name(resp));

    // a write in slot t sets slot t + 1, a write in clock 0 of t + 1 sets t + 2
    size_t first = c.offset < 0 ? slot + 1 : slot + 2;
    starts.resize(first + 1);
    lengths.resize(first + 1);
    lengths[first] = std::max(c.length, kSlotLenMin);
    extend(first + 12);

    // clock 3 and last clock of six slots, and the last clock before them when the write leaves room
    std::vector<IndexRead> reads;
    if (starts[first] - 1 > aim + 4) reads.push_back({starts[first] - 1, uint32_t(first - 1), nullptr});
    for (size_t k = first; k < first + 6; k++) {
      reads.push_back({starts[k] + 3, uint32_t(k), nullptr});
      reads.push_back({starts[k] + int64_t(lengths[k]) - 1, uint32_t(k), nullptr});
    }
    check_index_reads(env, &reads, tag);
    uint32_t back = env.rd(HLD_ENG_SLOT_LEN);
    env.check(back == c.length, tag + ": ENG_SLOT_LEN reads " + num(back) + " back");

    // the next write lands well after the reads
    slot = first + 8;
    while (starts[slot + 1] - 8 <= env.now()) {
      extend(slot + 3);
      slot++;
    }
  }
}

// A MONITOR job in a slot of 64 clocks cannot settle, let alone capture. Its
// capture has not ended by the last clock, so the job ends in clock 7 of the
// next slot, with the overrun fault as no check fired (sections 6.2 and 6.7).
// Three such jobs quarantine the path at a fault limit of 3.
void short_slot_monitor(HldEnv& env) {
  const int p = 0;
  const int jobs = 3;
  Meet m(env);
  m.slot_len = kSlotLenMin;
  m.fault_limit = uint32_t(jobs);
  m.mode[p] = HLD_MODE_MONITOR;
  env.mark_unhealthy(p);
  start(m);

  auto slot_clock = [&](int slot, int64_t clock) { return m.slot_start(slot) + clock; };
  auto raw_at = [&](int64_t aim) { return read_at(env, HLD_IRQ_RAW, aim, nullptr, "IRQ_RAW"); };
  for (int k = 0; k < jobs; k++) {
    const int dispatch = 4 * k;
    const bool last = k == jobs - 1;
    const std::string tag = "MONITOR job of slot " + num(dispatch) + " in 64-clock slots";

    // JOB_FAULT, and QUARANTINE for the last job, raised in clock 7 of the next slot
    uint32_t before = raw_at(slot_clock(dispatch + 1, 5));
    env.check((before & (HLD_IRQ_JOB_FAULT(p) | HLD_IRQ_QUARANTINE(p))) == 0,
              tag + ": IRQ_RAW " + hld_hex(before) + " in clock 5 of slot " + num(dispatch + 1) + ", before the job end");
    uint32_t after = raw_at(slot_clock(dispatch + 2, 3));
    env.check((after & HLD_IRQ_JOB_FAULT(p)) != 0, tag + ": JOB_FAULT not raised by clock 3 of slot " + num(dispatch + 2));
    env.check(((after & HLD_IRQ_QUARANTINE(p)) != 0) == last,
              tag + ": QUARANTINE " + (last ? "not raised" : "raised") + " by clock 3 of slot " + num(dispatch + 2));

    run_to(m, dispatch + 3, 0);
    uint32_t status = env.rd(HLD_JOB_STATUS(p));
    uint32_t want = uint32_t(kHldOutOverrun) | uint32_t(k + 1) << 8 | (last ? 1u << 4 : 0u);
    env.check(status == want, tag + ": JOB_STATUS " + hld_hex(status) + ", " + hld_hex(want) + " expected");
    env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  }

  // counts after the last job, then no job in quarantine
  run_to(m, 4 * jobs, 0);
  uint32_t status = env.rd(HLD_JOB_STATUS(p));
  uint32_t faults = env.rd(HLD_FAULT_COUNT(p)), misses = env.rd(HLD_MISS_COUNT(p));
  uint32_t complete = env.rd(HLD_COMPLETE_COUNT(p)), slack = env.rd(HLD_MIN_SLACK(p));
  uint32_t index = env.rd(HLD_CAPTURE_INDEX(p));
  const std::string tag = "MONITOR in 64-clock slots, after the quarantine";
  env.check(faults == uint32_t(jobs) && complete == uint32_t(jobs) && misses == 0,
            tag + ": FAULT_COUNT " + num(faults) + ", COMPLETE_COUNT " + num(complete) + ", MISS_COUNT " + num(misses) +
                ", " + num(jobs) + ", " + num(jobs) + " and 0 expected");
  env.check((slack & 0xFF) == 2, tag + ": MIN_SLACK " + hld_hex(slack) + ", 2 expected");
  env.check(index == 0, tag + ": CAPTURE_INDEX " + num(index) + ", no first transmit clock expected");
  run_to(m, 4 * jobs + 10, 0);
  uint32_t later = env.rd(HLD_JOB_STATUS(p)), complete_later = env.rd(HLD_COMPLETE_COUNT(p));
  env.check(later == status && complete_later == complete,
            tag + ": JOB_STATUS " + hld_hex(later) + " and COMPLETE_COUNT " + num(complete_later) +
                " changed in quarantine");
}

void test_eng_short_slot(HldEnv& env) {
  if (!engine_ready(env)) return;
  short_slot_monitor(env);
  short_slot_lengths(env);
  stop_traffic(env);
}

// ============================================================================
// Carrier commit meeting its switch clock
// ============================================================================
// Path 0 advances in every clock, so the advance that takes sample
// s_sw - 1, the switch clock, follows from one sampled SAMPLE_INDEX read.
void cfr_setup(HldEnv& env, int p, uint32_t thresh) {
  env.wr_ok(HLD_CFR_THRESH1(p), thresh);
  env.wr_ok(HLD_CFR_THRESH2(p), thresh);
  const double centre[2] = {-15.0, 15.0};
  for (uint32_t c = 0; c < 2; c++) {
    env.wr_ok(HLD_CAR_CTRL(p, c), HLD_CAR_CTRL_ENABLE);
    env.wr_ok(HLD_CAR_FREQ(p, c), uint16_t(int16_t(std::lround(centre[c] * 65536.0 / 368.64))));
    env.wr_ok(HLD_CAR_WEIGHT(p, c), 3500 + 500 * c);
    double fc = 0.5 * 40.0 / 368.64;
    for (uint32_t d = 0; d < HLD_PROTO_LEN; d++) {
      double x = 2.0 * fc * d;
      double sinc = d == 0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
      double window = 0.5 + 0.5 * std::cos(M_PI * d / 25.0);
      env.wr_ok(HLD_CAR_PROTO(p, c, d), uint16_t(int16_t(std::lround(32767.0 * sinc * window))));
    }
  }
}

struct CommitCase {
  const char* name;
  bool commit;
  int64_t offset;
};

void test_cfr_commit_switch(HldEnv& env) {
  const int p = 0;
  env.tx[p].gap = 0.0;
  env.dac[p].ready = 1.0;
  cfr_setup(env, p, 12000);
  env.run(200);

  const std::vector<CommitCase> cases = {{"CFR_COMMIT", true, -1},        {"CFR_COMMIT", true, 0},
                                         {"CFR_COMMIT", true, 1},         {"CFR_THRESH1 write", false, -1},
                                         {"CFR_THRESH1 write", false, 0}, {"CFR_THRESH1 write", false, 1},
                                         {"CAR_WEIGHT write", false, 0},  {"CAR_WEIGHT write", false, 1}};
  uint32_t thresh = 12000;
  int accepted = 0, refused = 0;
  for (const CommitCase& c : cases) {
    std::string tag = std::string(c.name) + " " + num(c.offset) + " clocks from the switch clock";
    env.run_until([&]() { return env.axi_idle(); }, 1000, "idle register port");
    env.run_until([&]() { return (env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_COMMIT_PENDING) == 0; }, 4000,
                  "end of the pending commit");
    int64_t commit = env.now() + 30;
    uint32_t resp = write_at(env, HLD_CFR_COMMIT(p), 1, commit, tag);
    env.check(resp == HLD_RESP_OKAY, tag + ": first commit answered " + response_name(resp));
    uint32_t switch_index = env.rd(HLD_SWITCH_INDEX(p));
    int64_t sampled = env.now() + 30;
    uint32_t index = read_at(env, HLD_SAMPLE_INDEX(p), sampled, nullptr, tag);
    int64_t switch_clock = sampled + int64_t(int32_t(switch_index - 1 - index));
    env.check(switch_clock > env.now() + 40, tag + ": switch clock " + num(switch_clock) + " too close to place the write");

    uint32_t addr = HLD_CFR_COMMIT(p), data = 1;
    if (!c.commit) {
      thresh = thresh == 12000 ? 10000 : 12000;
      addr = std::string(c.name) == "CFR_THRESH1 write" ? HLD_CFR_THRESH1(p) : HLD_CAR_WEIGHT(p, 1);
      data = addr == HLD_CFR_THRESH1(p) ? thresh : 3000 + 250 * uint32_t(accepted);
    }
    uint32_t before = env.rd(addr);
    resp = write_at(env, addr, data, switch_clock + c.offset, tag);
    uint32_t wanted = c.offset <= 0 ? HLD_RESP_SLVERR : HLD_RESP_OKAY;
    env.check(resp == wanted, tag + ": answered " + response_name(resp) + ", " + response_name(wanted) + " expected");
    if (resp == HLD_RESP_OKAY) accepted++;
    else refused++;

    // a refused write changes nothing, an accepted commit switches 512 samples on
    uint32_t after_switch = env.rd(HLD_SWITCH_INDEX(p));
    if (c.commit) {
      uint32_t expect = wanted == HLD_RESP_OKAY ? switch_index + HLD_CFR_SWITCH_DELAY : switch_index;
      env.check(after_switch == expect, tag + ": SWITCH_INDEX " + num(after_switch) + ", " + num(expect) + " expected");
    } else {
      uint32_t now = env.rd(addr);
      env.check(wanted == HLD_RESP_OKAY ? now == data : now == before,
                tag + ": register reads " + hld_hex(now) + " after the write");
    }
  }

  // A commit written in a path reset is cancelled at once and switches nothing
  env.run_until([&]() { return (env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_COMMIT_PENDING) == 0; }, 4000,
                "end of the pending commit");
  uint32_t active = env.rd(HLD_PATH_STATUS(p)) & (HLD_PATH_STATUS_CFR_BANK | HLD_PATH_STATUS_CFR_ACTIVE);
  env.wr_ok(HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET);
  env.wr_ok(HLD_CFR_THRESH1(p), 9000);
  uint32_t resp = env.write(HLD_CFR_COMMIT(p), 1);
  env.check(resp == HLD_RESP_OKAY, "CFR_COMMIT in a path reset answered " + response_name(resp));
  uint32_t status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & HLD_PATH_STATUS_COMMIT_PENDING) == 0, "CFR_COMMIT in a path reset left a commit pending");
  env.check(env.rd(HLD_SWITCH_INDEX(p)) == HLD_CFR_SWITCH_DELAY, "SWITCH_INDEX after a commit in a path reset");
  env.run(100);
  env.wr_ok(HLD_PATH_CTRL(p), 0);
  env.run(1500);
  status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & (HLD_PATH_STATUS_CFR_BANK | HLD_PATH_STATUS_CFR_ACTIVE)) == active,
            "active pulse bank changed by a commit in a path reset, PATH_STATUS " + hld_hex(status));
  env.check(refused == 5 && accepted == 3, num(refused) + " writes refused and " + num(accepted) + " accepted, 5 and 3 expected");
  uint32_t pulses = env.rd(HLD_CFR1_PULSE_COUNT(p));
  env.check(pulses > 0, "no pulse allocated in stage 1, the banks were never used");
  env.note("stage 1 pulses " + num(pulses));
}

// ============================================================================
// Engine configuration written around the capture start
// ============================================================================
// Paths 0 to 2 in ADAPT with a period of three slots dispatch one job in
// every slot, so each slot is the dispatch slot of one job and the solve
// slot of the one before. A register is toggled in clock 4, 5 or 6 of the
// slot and toggled back in mid-slot, inside the solve of the job before.
// The job dispatched takes the toggled value only from the write of clock
// 4, and the job that solves keeps its own values throughout. The ceiling
// of -128 dB rolls a judged candidate back and the correlation minimum of
// 0xFFFF fails the alignment, both only for the job that took them, and a
// longer ENG_SETTLE moves only that job's capture start.
struct ConfigToggle {
  const char* name;
  uint32_t addr;
  uint32_t base;
  uint32_t changed;
  bool is_signed;  // a 16-bit field read back sign-extended
};

const int64_t kToggleBackClock = 12000;

void test_eng_config_take(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  m.slot_len = kSlotOne;
  rotate_three(m, HLD_MODE_ADAPT);
  m.lambda = 16;
  start(m);

  const std::vector<ConfigToggle> toggles = {
      {"ENG_NUM_BASIS", HLD_ENG_NUM_BASIS, 1, 2, false},
      {"ENG_BASIS[0]", HLD_ENG_BASIS(0), basis_word(0), basis_word(1), false},
      {"ENG_TERM_CFG[0]", HLD_ENG_TERM_CFG(0), 0, HLD_TERM_CFG(0, 1, 1), false},
      {"ENG_MU", HLD_ENG_MU, 0x8000, 0x4000, false},
      {"ENG_LAMBDA", HLD_ENG_LAMBDA, 16, 400, false},
      {"ENG_NMSE_CEILING", HLD_ENG_NMSE_CEILING, 0xF600, 0x8000, true},
      {"ENG_CORR_MIN", HLD_ENG_CORR_MIN, 0x4000, 0xFFFF, false},
      {"ENG_SETTLE", HLD_ENG_SETTLE, 256, 320, false}};
  const int64_t clocks[3] = {kDispatchClock, kCaptureClock, kSelectClock};
  const int first = 4;
  int slot = first;
  for (const ConfigToggle& t : toggles) {
    for (int64_t clock : clocks) {
      std::string tag = std::string(t.name) + " in clock " + num(clock) + " of slot " + num(slot);

      write_okay_at(env, t.addr, t.changed, m.slot_start(slot) + clock, tag);
      uint32_t readback = t.is_signed ? uint32_t(int32_t(int16_t(t.changed))) : t.changed;
      env.check(env.rd(t.addr) == readback, tag + ": the register does not read the value written");

      // the vector solved in the slot before, compared with the model before this slot's solve ends
      for (uint32_t word = 0; word < 4; word++) rd_model(env, HLD_SOLVE_WINDOW(0) + 4 * word);
      rd_model(env, HLD_CAPTURE_INDEX(slot % 3));

      write_okay_at(env, t.addr, t.base, m.slot_start(slot) + kToggleBackClock, tag + ", back");
      slot++;
    }
  }

  // the last jobs solve and swap, every path is read
  run_to(m, slot + 2, 60);
  for (int p = 0; p < 3; p++) rd_model(env, HLD_CAPTURE_INDEX(p));
  for (uint32_t word = 0; word < 4; word++) rd_model(env, HLD_SOLVE_WINDOW(0) + 4 * word);
  int committed = 0;
  uint32_t faults = 0;
  for (int p = 0; p < 3; p++) {
    uint32_t status = rd_model(env, HLD_JOB_STATUS(p));
    rd_model(env, HLD_LAST_NMSE(p));
    uint32_t completes = rd_model(env, HLD_COMPLETE_COUNT(p));
    uint32_t path_faults = rd_model(env, HLD_FAULT_COUNT(p));
    for (uint32_t word = 0; word < 4; word++) rd_model(env, HLD_GOOD_WINDOW(p, 0) + 4 * word);
    if ((status & 0xF) == kHldOutCommitted) committed++;
    faults += path_faults;
    env.note(path_name(p) + ": JOB_STATUS " + hld_hex(status) + ", COMPLETE_COUNT " + num(completes) + ", FAULT_COUNT " +
             num(path_faults));
    env.check(completes >= 6, path_name(p) + ": only " + num(completes) + " jobs completed");
  }
  env.check(committed > 0, "no path ended with a committed job");
  // the roll-back and the alignment fault of the two jobs that took the clock-4 values
  env.check(faults >= 2, "the model counts " + num(faults) + " faults, at least 2 expected");
  env.check(env.compared_beats() > 0, "no DAC beat compared with the model");
  stop_traffic(env);
}

// ============================================================================
// Last good window outside ADAPT
// ============================================================================
// Path 0 commits its first candidate in slot 6, leaves ADAPT for MONITOR,
// takes a new starting vector in the coefficient store, goes OFF, passes an
// engine reset and enters ADAPT again. The window keeps the candidate until
// the starting-vector load of the new ADAPT epoch.
std::vector<uint32_t> window_words(HldEnv& env, int p, int words) {
  std::vector<uint32_t> seen;
  for (int k = 0; k < words; k++) {
    uint32_t value = 0;
    rd_model(env, HLD_GOOD_WINDOW(p, 0) + 4u * uint32_t(k), &value);
    seen.push_back(value & 0xFFFFFFu);
  }
  return seen;
}

std::string words_text(const std::vector<uint32_t>& words) {
  std::string s;
  for (uint32_t w : words) s += (s.empty() ? "" : " ") + hld_hex(w);
  return s;
}

void test_eng_good_window_modes(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  m.mode[0] = HLD_MODE_ADAPT;
  m.period[0] = 3;
  m.deadline[0] = 3;
  m.num_basis = 2;
  m.slot_len = kSlotOne;
  m.gain_ref[0] = 0;
  start(m);
  const int words = 4;

  run_to(m, 0, 100);
  std::vector<uint32_t> zero = window_words(env, 0, words);
  env.check(zero == std::vector<uint32_t>(words, 0), "window before the first load reads " + words_text(zero));

  // starting vector, then the first candidate judged in slot 6
  run_to(m, 2, 100);
  std::vector<uint32_t> start_vector = window_words(env, 0, words);
  run_to(m, 7, 100);
  std::vector<uint32_t> good = window_words(env, 0, words);
  env.note("last good vector after slot 6: " + words_text(good));
  env.check(good != start_vector, "the first candidate did not become the last good vector");

  // MONITOR from the boundary after the swap of the job of slot 6
  env.wr_ok(HLD_MODE(0), HLD_MODE_MONITOR);
  run_to(m, 9, 100);
  uint32_t status = env.rd(HLD_PATH_STATUS(0));
  env.check(((status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) == HLD_MODE_MONITOR, "path 0 not in MONITOR in slot 9");
  std::vector<uint32_t> seen = window_words(env, 0, words);
  env.check(seen == good, "window after the change to MONITOR reads " + words_text(seen));

  // a MONITOR capture and a new starting vector leave it
  run_to(m, 10, 100);
  const int32_t next_start[2] = {60000, -3000};
  for (uint32_t j = 0; j < 2; j++) {
    env.wr_ok(HLD_COEF_STORE(0, j), uint32_t(next_start[j]) & 0xFFFFFFu);
    env.wr_ok(HLD_COEF_STORE(0, j) + 4, j == 0 ? 0 : 1200);
  }
  seen = window_words(env, 0, words);
  env.check(seen == good, "window after a MONITOR capture and a store write reads " + words_text(seen));
  env.wr_ok(HLD_MODE(0), HLD_MODE_OFF);
  run_to(m, 11, 100);
  status = env.rd(HLD_PATH_STATUS(0));
  env.check(((status >> HLD_PATH_STATUS_MODE_SHIFT) & 3) == HLD_MODE_OFF, "path 0 not OFF in slot 11");
  seen = window_words(env, 0, words);
  env.check(seen == good, "window in OFF reads " + words_text(seen));

  // through an engine reset, and into ADAPT again
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.run(200);
  seen = window_words(env, 0, words);
  env.check(seen == good, "window in the engine reset reads " + words_text(seen));
  env.wr_ok(HLD_MODE(0), HLD_MODE_ADAPT);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  m.slot0 = release->perform + 1;
  run_to(m, 0, 3000);
  seen = window_words(env, 0, words);
  env.check(seen == good, "window after the engine reset, before the load, reads " + words_text(seen));

  // the load of the solve slot may change it at any clock, the next slot shows the new vector
  run_to(m, 1, 200);
  window_words(env, 0, words);
  run_to(m, 2, 100);
  seen = window_words(env, 0, words);
  std::vector<uint32_t> wanted = {uint32_t(next_start[0]) & 0xFFFFFFu, 0, uint32_t(next_start[1]) & 0xFFFFFFu, 1200};
  env.check(seen == wanted, "window after the new starting vector reads " + words_text(seen) + ", " + words_text(wanted) +
                                " expected");
  env.check((env.rd(HLD_JOB_STATUS(0)) & 0xF) == kHldOutCommitted, "starting-vector job of the new epoch not committed");
  stop_traffic(env);
}

// ============================================================================
// Engine load into a path held in reset
// ============================================================================
// Path 0 in ADAPT with a period of three slots. The solve of the job of
// slot 3 gives the end of the solve work, the load running just before it.
// A path reset then begins inside that load, ends inside it, and holds the
// path from the dispatch slot to past the deadline of the job.
struct LoadReset {
  const char* name;
  int job_slot;
  int from_slot;
  int64_t from_clock;
  int to_slot;
  int64_t to_clock;
  bool late;
};

void test_eng_load_path_reset(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  m.mode[0] = HLD_MODE_ADAPT;
  m.period[0] = 3;
  m.deadline[0] = 3;
  m.gain_ref[0] = 0x8000;
  start(m);
  env.mark_unhealthy(0);

  // solve busy of path 0 in slot 4
  int64_t solve_first = -1, solve_end = -1;
  run_to(m, 4, 0);
  while (env.now() < m.slot_start(4) + int64_t(m.slot_len) - 2000) {
    uint32_t status = env.rd(HLD_ENG_STATUS);
    if (((status >> 5) & 1) && ((status >> 3) & 3) == 0) {
      if (solve_first < 0) solve_first = env.now() - m.slot_start(4);
      solve_end = env.now() - m.slot_start(4);
    }
    env.run(10);
  }
  env.note("solve of path 0 busy from slot clock " + num(solve_first) + " to " + num(solve_end));
  if (!env.check(solve_end > 100, "no solve of path 0 seen in slot 4")) return;
  const int64_t inside = std::max<int64_t>(solve_end - 40, solve_first);

  const std::vector<LoadReset> cases = {
      {"reset begins inside the load", 6, 7, inside, 8, 3000, false},
      {"reset ends inside the load", 9, 9, 12000, 10, inside, false},
      {"reset over the whole load and past the deadline", 12, 12, 12000, 16, 1000, true}};
  for (const LoadReset& c : cases) {
    std::string tag = std::string(c.name) + ", job of slot " + num(c.job_slot);
    uint32_t misses = env.rd(HLD_MISS_COUNT(0)), completes = env.rd(HLD_COMPLETE_COUNT(0));
    write_at(env, HLD_PATH_CTRL(0), HLD_PATH_CTRL_RESET, m.slot_start(c.from_slot) + c.from_clock - 1, tag);
    int64_t reset_end = m.slot_start(c.to_slot) + c.to_clock;
    write_at(env, HLD_PATH_CTRL(0), 0, reset_end, tag);

    // the swap armed in clock 0 after the solve slot takes the first beat it meets
    int arm_slot = c.job_slot + 2;
    int64_t arm = m.slot_start(arm_slot);
    int64_t beat = std::max(arm + 1, reset_end + 1);
    int check_slot = int((beat - m.slot0) / int64_t(m.slot_len)) + 1;
    run_to(m, check_slot, 100);
    uint32_t status = 0;
    rd_model(env, HLD_PATH_STATUS(0), &status);
    env.check((status & HLD_PATH_STATUS_SWAP_ARMED) == 0 && (status & HLD_PATH_STATUS_DPD_VALID) != 0,
              tag + ": PATH_STATUS " + hld_hex(status) + " after the swap");
    uint32_t swap_index = 0;
    rd_model(env, HLD_SWAP_INDEX(0), &swap_index);
    if (reset_end >= arm) {
      uint32_t wanted = uint32_t(0) - HLD_DPD_INDEX_OFFSET;
      env.check(swap_index == wanted, tag + ": SWAP_INDEX " + hld_hex(swap_index) + ", the first beat after the reset " +
                                          hld_hex(wanted) + " expected");
    }
    // the release that found the late job still running reports the drop
    uint32_t job_status = rd_model(env, HLD_JOB_STATUS(0));
    uint32_t seen_completes = env.rd(HLD_COMPLETE_COUNT(0)), seen_misses = env.rd(HLD_MISS_COUNT(0));
    int outcome = c.late ? kHldOutDropped : kHldOutCommitted;
    env.check(int(job_status & 0xF) == outcome, tag + ": JOB_STATUS " + hld_hex(job_status) + ", outcome " + num(outcome) +
                                                   " expected");
    env.check(seen_completes >= completes + 1, tag + ": COMPLETE_COUNT " + num(seen_completes) + " after " + num(completes));
    // the late completion is a miss, and so is the release that found it still running
    uint32_t extra = c.late ? 2 : 0;
    env.check(seen_misses == misses + extra, tag + ": MISS_COUNT " + num(seen_misses) + ", " + num(misses + extra) + " expected");
  }
  stop_traffic(env);
}

// ============================================================================
// GAIN_REF written around the capture start and the latch
// ============================================================================
// Paths 0 to 2 in ADAPT with a period of three slots, so one ADAPT capture
// starts in every slot from slot 3 on. Each case takes the capture of one
// slot. A job takes GAIN_REF in clock 5, and one that took 0 latches its
// own value in clock e + latch delay unless GAIN_REF is no longer 0 there
// or is written in that clock.
enum GainWrite { kGainAtStart, kGainZeroAtLatch, kGainAfterLatch };

struct GainCase {
  const char* name;
  GainWrite kind;
  // clock of the write from the capture start (clock 5) or from the latch clock
  int64_t offset;
};

const uint32_t kGainValue = 0x7400;
const uint32_t kGainOther = 0x6000;

void test_eng_gain_ref_latch(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  rotate_three(m, HLD_MODE_ADAPT);
  for (int p = 0; p < 3; p++) m.gain_ref[p] = 0;
  start(m);
  const int64_t latch = capture_end_clock(m) + HldEngineModel::kGainLatchDelay;

  const std::vector<GainCase> cases = {{"write in clock 4", kGainAtStart, -1},
                                       {"write in clock 5", kGainAtStart, 0},
                                       {"write in clock 6", kGainAtStart, 1},
                                       {"0 written in the clock before the latch", kGainZeroAtLatch, -1},
                                       {"0 written in the latch clock", kGainZeroAtLatch, 0},
                                       {"write in the clock after the latch", kGainAfterLatch, 1}};
  int slot = 3;
  for (const GainCase& c : cases) {
    int p = slot % 3;
    std::string tag = std::string(c.name) + ", " + path_name(p) + " slot " + num(slot);
    const int64_t base = m.slot_start(slot);

    // GAIN_REF sampled in the clock after the latch shows the latch or what stopped it
    uint32_t wanted = kGainValue, model_next = 0, next = 0;
    bool latched = false;
    if (c.kind == kGainAtStart) {
      write_okay_at(env, HLD_GAIN_REF(p), kGainValue, base + kCaptureClock + c.offset, tag);
      next = read_at(env, HLD_GAIN_REF(p), base + latch + 1, &model_next, tag);
    } else {
      uint32_t data = kGainValue;
      if (c.kind == kGainZeroAtLatch) {
        write_at(env, HLD_GAIN_REF(p), kGainOther, base + 100, tag);
        latched = c.offset < 0;
        wanted = data = 0;
      }
      next = write_read_at(env, HLD_GAIN_REF(p), data, base + latch + c.offset, HLD_GAIN_REF(p), base + latch + 1,
                           &model_next, tag);
    }
    env.check(next == model_next, tag + ": GAIN_REF sampled in the clock after the latch reads " + hld_hex(next) +
                                      ", the model " + hld_hex(model_next));
    if (c.kind == kGainAfterLatch)
      env.check(model_next != 0 && model_next != kGainValue, tag + ": the model latched nothing before the write");

    run_to(m, slot, latch + 200);
    uint32_t model_end = 0;
    uint32_t seen = read_at(env, HLD_GAIN_REF(p), env.now() + 25, &model_end, tag);
    env.check(seen == model_end, tag + ": GAIN_REF reads " + hld_hex(seen) + ", the model " + hld_hex(model_end));
    if (latched)
      env.check(model_end != 0 && model_end != kGainOther, tag + ": the model's latch " + hld_hex(model_end));
    else
      env.check(model_end == wanted, tag + ": the model's GAIN_REF " + hld_hex(model_end) + ", " + hld_hex(wanted) +
                                         " expected");
    rd_model(env, HLD_LAST_NMSE(p));

    // GAIN_REF of the next case's path 0 from well before its capture start
    int q = (slot + 1) % 3;
    write_at(env, HLD_GAIN_REF(q), 0, base + std::max<int64_t>(20000, latch + 400), tag + ", clear for the next case");
    slot++;
  }

  // the gains used show in the solved vectors and the tables
  run_to(m, slot + 1, 60);
  for (int p = 0; p < 3; p++) {
    rd_model(env, HLD_LAST_NMSE(p));
    rd_model(env, HLD_JOB_STATUS(p));
    rd_model(env, HLD_GAIN_REF(p));
  }
  for (uint32_t word = 0; word < 2; word++) rd_model(env, HLD_SOLVE_WINDOW(0) + 4 * word);
  env.check(env.compared_beats() > 0, "no DAC beat compared with the model");
  stop_traffic(env);
}

// ============================================================================
// QUARANTINE_CLEAR around the held-delay decision
// ============================================================================
// Paths 0 to 2 in MONITOR with a period of three slots, one capture in
// every slot. After the first captures the loop delay grows by half a
// sample, so a capture that holds keeps DH and one that acquires moves it
// by about 16/32. Each case writes QUARANTINE_CLEAR in one clock around the
// decision clock e + R or the write clock e + W of a held capture.
struct DelayCase {
  const char* name;
  bool from_write;
  int64_t offset;
};

void test_eng_delay_clear(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  rotate_three(m, HLD_MODE_MONITOR);
  start(m);
  const int64_t end = capture_end_clock(m);
  const int64_t read = end + HldEngineModel::kHeldReadDelay;
  const int64_t write = end + HldEngineModel::kHeldWriteDelay;

  std::vector<DelayCase> cases = {{"clear in the clock before the decision clock", false, -1},
                                  {"clear in the decision clock", false, 0},
                                  {"clear in the clock after the decision clock", false, 1}};
  if (write != read)
    for (int64_t offset : {-1, 0, 1}) cases.push_back({"clear around the write clock", true, offset});

  // first acquisitions, then half a sample more loop delay on every path
  run_to(m, 2, write + 200);
  uint32_t first[3];
  for (int p = 0; p < 3; p++) {
    first[p] = env.rd(HLD_ENG_DELAY(p));
    env.check((first[p] & HLD_ENG_DELAY_HELD) != 0, path_name(p) + ": HELD not set after the first capture");
    env.obs.delay_step[p] = 0.5;
    env.obs.set_pa(p, false);
  }

  // three cases in three consecutive slots, then three slots in which the cleared paths acquire
  int slot = 3;
  for (size_t k = 0; k < cases.size(); k++) {
    if (k == 3) {
      slot += 3;
      run_to(m, slot - 1, write + 200);
      for (int p = 0; p < 3; p++) {
        env.obs.delay_step[p] = 0.0;
        env.obs.set_pa(p, false);
      }
    }
    const DelayCase& c = cases[k];
    int p = slot % 3;
    std::string tag = std::string(c.name) + " (" + num(c.offset) + "), " + path_name(p) + " slot " + num(slot);
    const int64_t base = m.slot_start(slot);
    uint32_t before = env.rd(HLD_ENG_DELAY(p));
    env.check((before & HLD_ENG_DELAY_HELD) != 0, tag + ": HELD not set before the case, ENG_DELAY " + hld_hex(before));

    // ENG_DELAY sampled in the clock after the capture's write, and after both writes
    int64_t clear = (c.from_write ? write : read) + c.offset;
    uint32_t model_next = 0, model_end = 0;
    uint32_t next = write_read_at(env, HLD_QUARANTINE_CLEAR(p), 1, base + clear, HLD_ENG_DELAY(p), base + write + 1,
                                  &model_next, tag);
    env.check(next == model_next, tag + ": ENG_DELAY sampled in the clock after the write clock reads " + hld_hex(next) +
                                      ", the model " + hld_hex(model_next));
    uint32_t after = read_at(env, HLD_ENG_DELAY(p), base + std::max(write, clear) + 8, &model_end, tag);
    env.check(after == model_end, tag + ": ENG_DELAY reads " + hld_hex(after) + ", the model " + hld_hex(model_end));

    // a clear that lands before the decision makes the capture acquire, one that lands with or after the write leaves HELD 0
    uint32_t old_dh = before & HLD_ENG_DELAY_VALUE_MASK, new_dh = model_end & HLD_ENG_DELAY_VALUE_MASK;
    bool acquired = new_dh != old_dh;
    if (!c.from_write && c.offset < 0)
      env.check(acquired && (model_end & HLD_ENG_DELAY_HELD), tag + ": the model did not acquire, ENG_DELAY " + hld_hex(model_end));
    if (clear >= write)
      env.check(!acquired && !(model_end & HLD_ENG_DELAY_HELD),
                tag + ": the model's ENG_DELAY " + hld_hex(model_end) + ", DH " + hld_hex(old_dh) + " without HELD expected");
    env.note(tag + ": ENG_DELAY " + hld_hex(before) + " before, " + hld_hex(after) + " after");
    slot++;
  }

  // the next captures of the cleared paths acquire
  run_to(m, slot + 3, 100);
  for (int p = 0; p < 3; p++) {
    uint32_t delay = 0;
    rd_model(env, HLD_ENG_DELAY(p), &delay);
    env.check((delay & HLD_ENG_DELAY_HELD) != 0, path_name(p) + ": HELD not set again, ENG_DELAY " + hld_hex(delay));
    uint32_t faults = env.rd(HLD_FAULT_COUNT(p));
    env.check(faults == 0, path_name(p) + ": " + num(faults) + " faults");
  }
  stop_traffic(env);
}

// ============================================================================
// Release rule written around the clocks that take it
// ============================================================================
// Path 1 in MONITOR with a period of two slots. JOB_PHASE written in clock
// 2 of slot t counts for the release at slot t + 1, written in clock 3 from
// slot t + 2 on. JOB_DEADLINE written in clock 1 of a release slot sets the
// deadline of that job, in clock 2 only those of later jobs.
struct RuleWrite {
  const char* name;
  uint32_t addr;
  uint32_t data;
  int slot;
  int64_t clock;
};

void test_eng_release_rule_write(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  const int p = 1;
  start_monitor_pair(m, p);

  const std::vector<RuleWrite> writes = {{"JOB_PHASE 1 in clock 2", HLD_JOB_PHASE(p), 1, 3, 2},
                                         {"JOB_PHASE 0 in clock 3", HLD_JOB_PHASE(p), 0, 8, 3},
                                         {"JOB_DEADLINE 1 in clock 1", HLD_JOB_DEADLINE(p), 1, 12, 1},
                                         {"JOB_DEADLINE 4", HLD_JOB_DEADLINE(p), 4, 12, 200},
                                         {"JOB_DEADLINE 1 in clock 2", HLD_JOB_DEADLINE(p), 1, 14, 2},
                                         {"JOB_DEADLINE 4", HLD_JOB_DEADLINE(p), 4, 14, 200}};
  // slots whose job completes, and the dropped release of slot 12
  const std::vector<int> jobs = {0, 2, 5, 7, 9, 10, 14};
  const int last = 16;

  size_t next = 0;
  uint32_t completes = env.rd(HLD_COMPLETE_COUNT(p));
  std::string seen_jobs;
  auto perform = [&](int slot, bool early) {
    for (; next < writes.size() && writes[next].slot == slot && (writes[next].clock < 100) == early; next++) {
      const RuleWrite& w = writes[next];
      write_okay_at(env, w.addr, w.data, m.slot_start(w.slot) + w.clock, w.name);
    }
  };
  for (int slot = 1; slot <= last; slot++) {
    perform(slot, true);
    // a MONITOR job completes in clock 0 after its dispatch slot
    run_to(m, slot, 100);
    uint32_t now = 0;
    rd_model(env, HLD_COMPLETE_COUNT(p), &now);
    rd_model(env, HLD_MISS_COUNT(p));
    rd_model(env, HLD_MIN_SLACK(p));
    bool ran = now != completes;
    bool wanted = std::find(jobs.begin(), jobs.end(), slot - 1) != jobs.end();
    if (ran) seen_jobs += " " + num(slot - 1);
    env.check(ran == wanted, "slot " + num(slot - 1) + ": " + (ran ? "a job completed" : "no job completed") + ", " +
                                 (wanted ? "one" : "none") + " expected by the release rule");
    completes = now;
    perform(slot, false);
  }
  uint32_t misses = env.rd(HLD_MISS_COUNT(p));
  env.check(misses == 1, "MISS_COUNT " + num(misses) + ", 1 expected for the release of slot 12 with deadline 13");
  env.note("jobs completed after slots" + seen_jobs);
  stop_traffic(env);
}

// ============================================================================
// Path reset and boundary writes in the clock of a swap beat
// ============================================================================
// Path 0 advances in every clock. A BOUNDARY_PERIOD write in clock w
// restarts the counter, so with offset 0 the beats of clocks w + 1 + kP*k
// are boundaries. A software swap requested 30 clocks ahead takes the next
// of them, the beat of clock B. PATH_CTRL.RESET or BOUNDARY_OFFSET is then
// written in clock B - 1, B or B + 1.
const int64_t kEdgePeriod = 100;
const uint32_t kEdgeOffset = 40;

struct BeatCase {
  const char* name;
  bool reset;
  int64_t offset;
};

void test_path_swap_beat_edge(HldEnv& env) {
  const int p = 0;
  env.tx[p].gap = 0.0;
  env.dac[p].ready = 1.0;
  env.run(200);

  const std::vector<BeatCase> cases = {{"PATH_CTRL.RESET", true, -1},     {"PATH_CTRL.RESET", true, 0},
                                       {"PATH_CTRL.RESET", true, 1},      {"BOUNDARY_OFFSET", false, -1},
                                       {"BOUNDARY_OFFSET", false, 0},     {"BOUNDARY_OFFSET", false, 1}};
  for (const BeatCase& c : cases) {
    std::string tag = std::string(c.name) + " written " + num(c.offset) + " clocks from the swap beat";
    env.run_until([&]() { return env.axi_idle(); }, 1000, "idle register port");
    env.wr_ok(HLD_BOUNDARY_OFFSET(p), 0);
    int64_t restart = env.now() + 30;
    write_at(env, HLD_BOUNDARY_PERIOD(p), uint32_t(kEdgePeriod), restart, tag);
    int64_t beat = restart + 1 + 3 * kEdgePeriod;
    uint32_t resp = write_at(env, HLD_SWAP_REQ(p), 1, beat - 30, tag);
    env.check(resp == HLD_RESP_OKAY, tag + ": SWAP_REQ answered " + response_name(resp));
    uint32_t bank = env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_DPD_BANK;

    uint32_t addr = c.reset ? HLD_PATH_CTRL(p) : HLD_BOUNDARY_OFFSET(p);
    uint32_t data = c.reset ? HLD_PATH_CTRL_RESET : kEdgeOffset;
    write_okay_at(env, addr, data, beat + c.offset, tag);
    env.run(20);
    uint32_t status = 0;
    rd_model(env, HLD_PATH_STATUS(p), &status);
    // the beat of clock B is judged by the rule and the reset state of that clock
    bool swapped = c.offset >= 0;
    env.check(((status & HLD_PATH_STATUS_DPD_BANK) != bank) == swapped && ((status & HLD_PATH_STATUS_SWAP_ARMED) == 0) == swapped,
              tag + ": PATH_STATUS " + hld_hex(status) + ", the swap " + (swapped ? "taken" : "still armed") + " expected");
    if (c.reset) {
      // the reset clears the drain of a swap beat, an armed swap still blocks the bank
      env.check(((status & HLD_PATH_STATUS_DPD_WRITE_BLOCKED) != 0) == !swapped,
                tag + ": PATH_STATUS " + hld_hex(status) + " in the reset");
      write_at(env, HLD_PATH_CTRL(p), 0, env.now() + 30, tag);
    }
    // a swap still armed takes the first boundary of the rule after the reset or the write
    env.run(kEdgePeriod + 60);
    rd_model(env, HLD_PATH_STATUS(p), &status);
    rd_model(env, HLD_SWAP_INDEX(p));
    env.check((status & HLD_PATH_STATUS_SWAP_ARMED) == 0, tag + ": swap still armed, PATH_STATUS " + hld_hex(status));
    env.check((status & HLD_PATH_STATUS_DPD_BANK) != bank, tag + ": no swap taken, PATH_STATUS " + hld_hex(status));
  }
  env.check(env.compared_beats() > 0, "no DAC beat compared with the model");
}

// ============================================================================
// Capture of a path held in reset
// ============================================================================
// Path 1 in MONITOR with a period of two slots captures from clock 262 of
// its dispatch slot, the transmit window to clock 2,309 and the observed
// window to clock 2,373. A path reset begins before the first transmit
// clock, inside the transmit window, after it, or holds the path through
// the whole slot.
struct CaptureReset {
  const char* name;
  int64_t from;
  int64_t to;
  // outcome the specification fixes, or -1 where the model alone decides
  int outcome;
};

void test_eng_capture_path_reset(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  const int p = 1;
  start_monitor_pair(m, p);

  const std::vector<CaptureReset> cases = {{"reset before the first transmit clock", 100, 1100, -1},
                                           {"reset inside the transmit window", 1000, 1500, kHldOutCaptureGap},
                                           {"reset after the transmit window", 2330, 2400, -1},
                                           {"reset through the slot", 3, int64_t(m.slot_len) + 100, kHldOutOverrun}};
  int slot = 2;
  for (const CaptureReset& c : cases) {
    std::string tag = std::string(c.name) + ", slot " + num(slot);
    write_at(env, HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET, m.slot_start(slot) + c.from - 1, tag);
    write_at(env, HLD_PATH_CTRL(p), 0, m.slot_start(slot) + c.to, tag);
    run_to(m, slot + 1, 200);
    uint32_t status = 0;
    uint32_t model = rd_model(env, HLD_JOB_STATUS(p), &status);
    rd_model(env, HLD_CAPTURE_INDEX(p));
    rd_model(env, HLD_FAULT_COUNT(p));
    rd_model(env, HLD_LAST_NMSE(p));
    env.note(tag + ": JOB_STATUS " + hld_hex(status) + ", the model " + hld_hex(model));
    if (c.outcome >= 0)
      env.check(int(model & 0xF) == c.outcome, tag + ": the model's outcome " + num(model & 0xF) + ", " + num(c.outcome) +
                                                   " expected");
    slot += 2;
  }
  stop_traffic(env);
}

// ============================================================================
// Engine reset around the arming clock of a loaded set
// ============================================================================
// Path 0 alone in ADAPT loads its starting vector in slot 1, and step 1 of
// the next boundary arms its swap in clock 0 of slot 2, the arming clock a.
// An engine reset begins in clock a - 1, a or a + 1 and is held past the
// first boundary beat after a. BOUNDARY_PERIOD is written so that this beat
// comes kArmBeat clocks after a, which keeps an armed swap waiting inside
// the reset. Where nothing is armed, a software swap written in the reset
// takes the same beat and puts the loaded set on air, where the scoreboard
// compares it with the model. Each case starts a new ADAPT epoch.
//
// A reset in clock a - 1 cuts the solve slot. The model keeps the load only
// when it knows that the load ended before the reset, so that case runs last
// with the load end measured in the solve slots of the cases before it.
struct ArmReset {
  const char* name;
  int64_t offset;
};

const uint32_t kArmPeriod = 1000;
const int64_t kArmBeat = 401;

// inactive bank terms that no load writes
const uint32_t kMarkFirst = HLD_TERM_CFG(0, 3, 3);
const uint32_t kMarkLast = HLD_TERM_CFG(1, 2, 1);

const uint32_t kStatusFields = HLD_PATH_STATUS_DPD_BANK | HLD_PATH_STATUS_DPD_VALID | HLD_PATH_STATUS_SWAP_ARMED |
                               HLD_PATH_STATUS_DPD_WRITE_BLOCKED | (3u << HLD_PATH_STATUS_MODE_REQ_SHIFT) |
                               (3u << HLD_PATH_STATUS_MODE_SHIFT);

uint32_t status_fields(uint32_t bank, bool valid, bool armed, uint32_t mode) {
  return (bank ? HLD_PATH_STATUS_DPD_BANK : 0) | (valid ? HLD_PATH_STATUS_DPD_VALID : 0) |
         (armed ? HLD_PATH_STATUS_SWAP_ARMED | HLD_PATH_STATUS_DPD_WRITE_BLOCKED : 0) |
         (HLD_MODE_ADAPT << HLD_PATH_STATUS_MODE_REQ_SHIFT) | (mode << HLD_PATH_STATUS_MODE_SHIFT);
}

void check_status_at(HldEnv& env, int p, int64_t aim, uint32_t wanted, const std::string& tag) {
  uint32_t model = 0;
  uint32_t seen = read_at(env, HLD_PATH_STATUS(p), aim, &model, tag);
  env.check((seen & kStatusFields) == wanted && (model & kStatusFields) == wanted,
            tag + ": PATH_STATUS " + hld_hex(seen) + ", the model " + hld_hex(model) + ", fields " + hld_hex(wanted) +
                " expected");
}

// DPD_TERM_CFG of terms 0 and 7, read by software
void check_terms(HldEnv& env, int p, uint32_t first, uint32_t last, const std::string& tag) {
  const uint32_t terms[2] = {0, 7};
  const uint32_t wanted[2] = {first, last};
  for (int k = 0; k < 2; k++) {
    uint32_t seen = 0;
    uint32_t model = rd_model(env, HLD_DPD_TERM_CFG(p, terms[k]), &seen);
    env.check(seen == wanted[k] && model == wanted[k], tag + ": DPD_TERM_CFG[" + num(terms[k]) + "] reads " +
                                                           hld_hex(seen) + ", the model " + hld_hex(model) + ", " +
                                                           hld_hex(wanted[k]) + " expected");
  }
}

// JOB_STATUS outcome and the three counters, from the design and the model
struct JobView {
  uint32_t outcome, completes, misses, faults;
};

JobView job_view(HldEnv& env, int p, JobView* model) {
  JobView seen{};
  model->outcome = rd_model(env, HLD_JOB_STATUS(p), &seen.outcome) & 0xF;
  seen.outcome &= 0xF;
  model->completes = rd_model(env, HLD_COMPLETE_COUNT(p), &seen.completes);
  model->misses = rd_model(env, HLD_MISS_COUNT(p), &seen.misses);
  model->faults = rd_model(env, HLD_FAULT_COUNT(p), &seen.faults);
  return seen;
}

void check_job(HldEnv& env, int p, uint32_t outcome, const JobView& counts, const std::string& tag) {
  JobView model{};
  JobView seen = job_view(env, p, &model);
  for (const JobView* v : {&seen, &model}) {
    std::string who = v == &seen ? "" : "the model's ";
    env.check(v->outcome == outcome, tag + ": " + who + "JOB_STATUS outcome " + num(v->outcome) + ", " + num(outcome) +
                                         " expected");
    env.check(v->completes == counts.completes && v->misses == counts.misses && v->faults == counts.faults,
              tag + ": " + who + "COMPLETE_COUNT, MISS_COUNT, FAULT_COUNT " + num(v->completes) + ", " +
                  num(v->misses) + ", " + num(v->faults) + ", " + num(counts.completes) + ", " + num(counts.misses) +
                  ", " + num(counts.faults) + " expected");
  }
}

void test_eng_reset_arm_clock(HldEnv& env) {
  if (!engine_ready(env)) return;
  Meet m(env);
  const int p = 0;
  m.mode[p] = HLD_MODE_ADAPT;
  env.wr_ok(HLD_DPD_TERM_CFG(p, 0), kMarkFirst);
  env.wr_ok(HLD_DPD_TERM_CFG(p, 7), kMarkLast);
  start(m);

  // loaded set: term 0 enabled with the delays of ENG_TERM_CFG[0], the other terms off
  const uint32_t loaded_first = HLD_TERM_CFG(1, 0, 0), loaded_last = 0;

  const std::vector<ArmReset> cases = {{"reset from the arming clock", 0},
                                       {"reset from the clock after the arming clock", 1},
                                       {"reset from the clock before the arming clock", -1}};
  uint32_t bank = 0;
  bool valid = false;
  int64_t load_first = -1, load_last = -1;
  for (const ArmReset& c : cases) {
    const std::string tag = c.name;
    const int64_t arm = m.slot_start(2);
    const int64_t beat = arm + kArmBeat;
    const bool armed = c.offset > 0;
    const int64_t solve_read = int64_t(m.slot_len) - 3000;
    JobView model{};
    JobView counts{};

    if (c.offset >= 0) {
      // The model publishes JOB_STATUS at the end of the solve slot, and
      // the scoreboard compares a read in that slot with the value at its
      // end. The load end is therefore polled only in a solve slot that ends
      // before the reset. Section 5.7 puts the committed outcome in the
      // clock in which the load ends.
      run_to(m, 1, 0);
      HldSolveWatch load = hld_watch_outcome(env, m.slot_start(1), m.slot_start(1) + solve_read, kHldOutCommitted);
      env.note(tag + ": starting-vector load ends in solve slot clock " + num(hld_event_first(load)) + " .. " +
               num(load.status_new));
      if (!env.check(load.status_new >= 0, tag + ": placement: the starting-vector load has not ended by clock " +
                                               num(solve_read) + " of its solve slot"))
        return;
      if (load_last < 0) {
        load_first = hld_event_first(load);
        load_last = load.status_new;
      }
      env.check(hld_event_first(load) <= load_last && load.status_new >= load_first,
                tag + ": starting-vector load ends in clock " + num(hld_event_first(load)) + " .. " +
                    num(load.status_new) + ", " + num(load_first) + " .. " + num(load_last) + " before");
      run_to(m, 1, solve_read);
      check_status_at(env, p, env.now() + 25, status_fields(bank, valid, false, HLD_MODE_ADAPT), tag + ", solve slot");
      counts = job_view(env, p, &model);
      env.check(counts.outcome == kHldOutCommitted,
                tag + ": JOB_STATUS outcome " + num(counts.outcome) + " in clock " + num(solve_read) +
                    " of the solve slot, after the load end");
    } else {
      // job registers read before the solve slot that the reset cuts
      counts = job_view(env, p, &model);
      if (HldEngineRef* ref = env.engine_ref()) ref->set_solve_end_clocks(load_first, load_last, -1, -1, 0);
      env.check(load_last >= 0 && load_last < int64_t(m.slot_len) - 1,
                tag + ": placement: the starting-vector load ends in clock " + num(load_last) +
                    " of its solve slot, not before the reset");
      run_to(m, 1, solve_read);
      check_status_at(env, p, env.now() + 25, status_fields(bank, valid, false, HLD_MODE_ADAPT), tag + ", solve slot");
    }
    write_okay_at(env, HLD_BOUNDARY_PERIOD(p), kArmPeriod, beat - 1 - int64_t(kArmPeriod), tag);

    // the reset begins in the clock after the write is performed
    write_okay_at(env, HLD_CTRL, HLD_CTRL_ENGINE_RESET, arm + c.offset - 1, tag);
    check_status_at(env, p, arm + 20, status_fields(bank, valid, armed, HLD_MODE_OFF), tag + ", in the reset");
    check_job(env, p, 0, counts, tag + ", in the reset");
    check_terms(env, p, loaded_first, loaded_last, tag + ", in the reset");

    // software owns the inactive bank unless a swap is armed
    uint32_t wanted = armed ? HLD_RESP_SLVERR : HLD_RESP_OKAY;
    uint32_t resp = write_at(env, HLD_DPD_TERM_CFG(p, 7), loaded_last, arm + 150, tag);
    env.check(resp == wanted, tag + ": inactive bank write answered " + response_name(resp) + ", " +
                                  response_name(wanted) + " expected");
    resp = write_at(env, HLD_SWAP_REQ(p), 1, arm + 200, tag);
    env.check(resp == wanted, tag + ": SWAP_REQ answered " + response_name(resp) + ", " + response_name(wanted) +
                                  " expected");

    // both kinds of swap take the first boundary beat after the arming clock
    uint32_t sample = read_at(env, HLD_SAMPLE_INDEX(p), arm + 250, nullptr, tag);
    check_status_at(env, p, beat - 20, status_fields(bank, valid, true, HLD_MODE_OFF), tag + ", before the beat");
    check_status_at(env, p, beat + 40, status_fields(bank ^ 1, true, false, HLD_MODE_OFF), tag + ", after the beat");
    uint32_t swap_index = 0;
    rd_model(env, HLD_SWAP_INDEX(p), &swap_index);
    int64_t swap_clock = arm + 250 + int64_t(int32_t(swap_index + HLD_DPD_INDEX_OFFSET - sample));
    env.check(swap_clock == beat, tag + ": swap beat " + num(swap_clock - arm) + " clocks after the arming clock, " +
                                      num(kArmBeat) + " expected");
    check_job(env, p, 0, counts, tag + ", after the swap");
    bank ^= 1;
    valid = true;

    // marks for the next load, then the release
    write_okay_at(env, HLD_DPD_TERM_CFG(p, 0), kMarkFirst, beat + 80, tag);
    write_okay_at(env, HLD_DPD_TERM_CFG(p, 7), kMarkLast, beat + 110, tag);
    check_terms(env, p, kMarkFirst, kMarkLast, tag + ", marked");
    write_okay_at(env, HLD_CTRL, 0, beat + 200, tag);
    m.slot0 = beat + 201;

    // ADAPT again from clock 1 of slot 0, nothing counted for the job
    run_to(m, 0, 3000);
    const uint32_t resumed = status_fields(bank, valid, false, HLD_MODE_ADAPT);
    check_status_at(env, p, env.now() + 25, resumed, tag + ", after the reset");
    check_job(env, p, 0, counts, tag + ", after the reset");
  }

  // the next epoch loads its starting vector over the marks and swaps it in
  const std::string tag = "load after the last reset";
  const int64_t arm = m.slot_start(2);
  const int64_t beat = arm + kArmBeat;
  run_to(m, 1, int64_t(m.slot_len) - 3000);
  write_okay_at(env, HLD_BOUNDARY_PERIOD(p), kArmPeriod, beat - 1 - int64_t(kArmPeriod), tag);
  check_status_at(env, p, arm + 20, status_fields(bank, valid, true, HLD_MODE_ADAPT), tag + ", armed");
  check_terms(env, p, loaded_first, loaded_last, tag);
  check_status_at(env, p, beat + 40, status_fields(bank ^ 1, true, false, HLD_MODE_ADAPT), tag + ", after the beat");
  env.check(env.compared_beats() > 0, "no DAC beat compared with the model");
  stop_traffic(env);
}

}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_meeting_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"eng_slot_len_write",  test_eng_slot_len_write,  true, false, {1}, 200000},
      {"eng_short_slot",      test_eng_short_slot,      true, false, {1}, 200000},
      {"cfr_commit_switch",   test_cfr_commit_switch,   true, false, {1}, 200000},
      {"eng_config_take",     test_eng_config_take,     true, false, {1}, 1100000},
      {"eng_good_window_modes", test_eng_good_window_modes, true, false, {1}, 700000},
      {"eng_load_path_reset", test_eng_load_path_reset, true, false, {1}, 700000},
      {"eng_gain_ref_latch",  test_eng_gain_ref_latch,  true, false, {1}, 500000},
      {"eng_delay_clear",     test_eng_delay_clear,     true, false, {1}, 600000},
      {"eng_release_rule_write", test_eng_release_rule_write, true, false, {1}, 600000},
      {"path_swap_beat_edge", test_path_swap_beat_edge, true, false, {1}, 100000},
      {"eng_capture_path_reset", test_eng_capture_path_reset, true, false, {1}, 400000},
      {"eng_reset_arm_clock", test_eng_reset_arm_clock, true, false, {1}, 400000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
