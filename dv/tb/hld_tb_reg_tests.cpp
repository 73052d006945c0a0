// ============================================================================
// hld_tb_reg_tests.cpp : signed read-back, held swap requests, short resets
// ============================================================================

#include <memory>
#include <string>
#include <vector>

#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const double kFsIn = 368.64e6;
const int kRecordLen = 8192;

// slot clocks of the capture and the default capture set-up
const int64_t kSelectClock = 6;
const int64_t kSettle = 256;
const int64_t kObsOffset = 64;
const int64_t kWindowBeats = 2048;
const uint32_t kSlotLen = 29000;

std::string num(int64_t v) { return std::to_string(v); }

uint32_t sext(uint32_t value, int bits) { return uint32_t(int32_t(value << (32 - bits)) >> (32 - bits)); }

// ============================================================================
// Helpers
// ============================================================================
struct Engine {
  HldEnv& env;
  uint32_t num_basis = 1;
  uint32_t mode[kPaths] = {0, 0, 0, 0};
  uint32_t period[kPaths] = {4, 4, 4, 4};
  uint32_t deadline[kPaths] = {4, 4, 4, 4};
  uint32_t phase[kPaths] = {0, 1, 2, 3};
  uint32_t gain_ref[kPaths] = {0x8000, 0x8000, 0x8000, 0x8000};
  int32_t start_vector[kPaths][2][2] = {};
  double rms = 8000.0;
  uint32_t obs_power_min = 0x100;
  int64_t slot0 = 0;

  explicit Engine(HldEnv& e) : env(e) {
    for (auto& vector : start_vector) vector[0][0] = 65536;
  }
  int64_t slot_start(int slot) const { return slot0 + int64_t(slot) * kSlotLen; }
};

bool engine_ready(HldEnv& env) {
  bool ok = true;
  if (!env.engine_model()) ok = env.check(false, "the engine model is not built into this testbench");
  if (!env.obs.available()) ok = env.check(false, "the PA model is not built into this testbench") && ok;
  return ok;
}

// configuration in the engine reset, slot 0 starts after its release
void start(Engine& m) {
  HldEnv& env = m.env;
  auto record = std::make_shared<std::vector<HldIq>>(hld_tb_multitone(env.seed * 7919 + 1, kRecordLen, kFsIn, 36e6, m.rms, 8.0));
  for (int p = 0; p < kPaths; p++) {
    auto next = std::make_shared<size_t>(0);
    env.tx[p].source = [record, next]() { return (*record)[(*next)++ % record->size()]; };
    env.tx[p].enabled = true;
    env.tx[p].gap = 0.0;
    env.dac[p].ready = 1.0;
    env.dac[p].stalled = false;
  }

  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, kSlotLen);
  env.wr_ok(HLD_ENG_NUM_BASIS, m.num_basis);
  env.wr_ok(HLD_ENG_OBS_POWER_MIN, m.obs_power_min);
  for (uint32_t j = 0; j < 2; j++) env.wr_ok(HLD_ENG_BASIS(j), j << 3);
  for (int p = 0; p < kPaths; p++) {
    env.wr_ok(HLD_JOB_PERIOD(p), m.period[p]);
    env.wr_ok(HLD_JOB_DEADLINE(p), m.deadline[p]);
    env.wr_ok(HLD_JOB_PHASE(p), m.phase[p]);
    env.wr_ok(HLD_GAIN_REF(p), m.gain_ref[p]);
    for (uint32_t j = 0; j < 2; j++) {
      env.wr_ok(HLD_COEF_STORE(p, j), uint32_t(m.start_vector[p][j][0]) & 0xFFFFFF);
      env.wr_ok(HLD_COEF_STORE(p, j) + 4, uint32_t(m.start_vector[p][j][1]) & 0xFFFFFF);
    }
    env.wr_ok(HLD_MODE(p), m.mode[p]);
  }
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  m.slot0 = release->perform + 1;
}

void run_to(Engine& m, int slot, int64_t offset) {
  int64_t target = m.slot_start(slot) + offset;
  if (target > m.env.now()) m.env.run(target - m.env.now());
}

void stop_traffic(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.dac[p].ready = 1.0;
  }
  env.run(400);
}

// Write performed in clock aim, both channels handshaken in the clock before
HldAxiOpPtr write_at(HldEnv& env, uint32_t addr, uint32_t data, int64_t aim, const std::string& tag) {
  if (aim - 20 > env.now()) env.run(aim - 20 - env.now());
  auto op = env.post_write(addr, data, aim - 1, true);
  env.wait(op, 40000);
  env.check(op->perform == aim, tag + ": write of " + hld_hex(data) + " to " + hld_hex(addr) + " performed " +
                                    num(op->perform - aim) + " clocks from its aim");
  return op;
}

std::string response_name(uint32_t resp) {
  return resp == HLD_RESP_OKAY ? "OKAY" : resp == HLD_RESP_SLVERR ? "SLVERR" : num(resp);
}

// read that must give exactly want
void expect_read(HldEnv& env, uint32_t addr, uint32_t want, const std::string& name) {
  uint32_t value = 0;
  uint32_t resp = env.read(addr, &value);
  env.check(resp == HLD_RESP_OKAY && value == want, name + " at " + hld_hex(addr) + " reads " + hld_hex(value) + " (" +
                                                        response_name(resp) + "), expected " + hld_hex(want));
}

// read of a signed field that must be sign-extended from its top bit
uint32_t read_signed(HldEnv& env, uint32_t addr, int bits, const std::string& name) {
  uint32_t value = 0;
  uint32_t resp = env.read(addr, &value);
  env.check(resp == HLD_RESP_OKAY, name + " read answered " + response_name(resp));
  env.check(value == sext(value, bits), name + " reads " + hld_hex(value) + ", not sign-extended from bit " + num(bits - 1));
  return value;
}

// ============================================================================
// Signed fields read back sign-extended
// ============================================================================
struct SignedWrite {
  uint32_t data;
  uint32_t want;
};

// sign bit set and clear, with and without data in the bits above the field
const std::vector<SignedWrite> kWrites16 = {{0x00008001u, 0xFFFF8001u}, {0x00007FFFu, 0x00007FFFu}, {0x0000FFFFu, 0xFFFFFFFFu},
                                            {0xFFFF0123u, 0x00000123u}, {0x12348000u, 0xFFFF8000u}, {0x00000000u, 0x00000000u}};
const std::vector<SignedWrite> kWrites24 = {{0x00800000u, 0xFF800000u}, {0x007FFFFFu, 0x007FFFFFu}, {0xFFFFFFFFu, 0xFFFFFFFFu},
                                            {0xFF000001u, 0x00000001u}, {0x00C00000u, 0xFFC00000u}, {0x00000000u, 0x00000000u}};

void signed_writes(HldEnv& env, uint32_t addr, const std::vector<SignedWrite>& writes, const std::string& name) {
  for (auto& w : writes) {
    env.wr_ok(addr, w.data);
    expect_read(env, addr, w.want, name + " written " + hld_hex(w.data));
  }
}

void test_signed_readback(HldEnv& env) {
  if (!engine_ready(env)) return;

  // reset values
  expect_read(env, HLD_ENG_NMSE_CEILING, 0xFFFFF600u, "ENG_NMSE_CEILING after rst_n");
  for (int p = 0; p < kPaths; p++) {
    expect_read(env, HLD_MIN_SLACK(p), 0x0000007Fu, "MIN_SLACK[" + num(p) + "] after rst_n");
    expect_read(env, HLD_LAST_NMSE(p), 0, "LAST_NMSE[" + num(p) + "] after rst_n");
    for (uint32_t c = 0; c < HLD_NUM_CARRIERS; c++) {
      expect_read(env, HLD_CAR_FREQ(p, c), 0, "CAR_FREQ[" + num(p) + "][" + num(c) + "] after rst_n");
      expect_read(env, HLD_CAR_PROTO(p, c, 0), 0, "CAR_PROTO[" + num(p) + "][" + num(c) + "][0] after rst_n");
    }
  }

  // writable signed fields
  signed_writes(env, HLD_ENG_NMSE_CEILING, kWrites16, "ENG_NMSE_CEILING");
  env.wr_ok(HLD_ENG_NMSE_CEILING, 0xF600);
  for (int p = 0; p < kPaths; p++) {
    for (uint32_t c = 0; c < HLD_NUM_CARRIERS; c++) {
      std::string where = "[" + num(p) + "][" + num(c) + "]";
      signed_writes(env, HLD_CAR_FREQ(p, c), kWrites16, "CAR_FREQ" + where);
      for (uint32_t k : {0u, 13u, 24u}) signed_writes(env, HLD_CAR_PROTO(p, c, k), kWrites16, "CAR_PROTO" + where + "[" + num(k) + "]");
    }
    for (uint32_t j : {0u, 1u, 31u})
      for (uint32_t part = 0; part < 2; part++)
        signed_writes(env, HLD_COEF_STORE(p, j) + 4 * part, kWrites24,
                      "coefficient store[" + num(p) + "][" + num(j) + "]" + (part ? ".im" : ".re"));
  }

  // Path 0 adapts from a starting vector with both signs. Path 1 monitors
  // with a slack of 2 and path 3 with a slack of -1. Path 2 monitors with
  // its PA gain doubled and GAIN_REF near 2.0, so its error is larger than
  // its signal and LAST_NMSE is positive.
  Engine m(env);
  m.num_basis = 2;
  m.rms = 4000.0;
  m.obs_power_min = 0x40;
  m.mode[0] = HLD_MODE_ADAPT;
  m.mode[1] = m.mode[2] = m.mode[3] = HLD_MODE_MONITOR;
  m.deadline[3] = 1;
  m.gain_ref[2] = 0xFFFF;
  const int32_t vector[2][2] = {{-65536, 700}, {1500, -900}};
  for (int j = 0; j < 2; j++)
    for (int part = 0; part < 2; part++) m.start_vector[0][j][part] = vector[j][part];
  env.obs.setup(false, 120.0);
  env.obs.set_pa(2, false, 2.0);
  env.mark_unhealthy(3);
  start(m);

  // the starting vector becomes the last good vector in slot 1
  run_to(m, 2, 1000);
  for (uint32_t j = 0; j < 2; j++)
    for (uint32_t part = 0; part < 2; part++)
      expect_read(env, HLD_GOOD_WINDOW(0, j) + 4 * part, uint32_t(vector[j][part]),
                  "last good vector[0][" + num(j) + "]" + (part ? ".im" : ".re"));

  // MONITOR captures of paths 1 and 2 end in slots 1 and 2, the drop of path 3 is in slot 3
  run_to(m, 4, 1000);
  uint32_t nmse_low = read_signed(env, HLD_LAST_NMSE(1), 16, "LAST_NMSE[1]");
  uint32_t nmse_high = read_signed(env, HLD_LAST_NMSE(2), 16, "LAST_NMSE[2]");
  env.check(int32_t(nmse_low) < 0, "LAST_NMSE[1] of a normal capture reads " + hld_hex(nmse_low) + ", not negative");
  env.check(int32_t(nmse_high) > 0, "LAST_NMSE[2] with the doubled loop gain reads " + hld_hex(nmse_high) + ", not positive");
  expect_read(env, HLD_MIN_SLACK(1), 0x00000002u, "MIN_SLACK[1] with JOB_DEADLINE 4");
  expect_read(env, HLD_MIN_SLACK(3), 0xFFFFFFFFu, "MIN_SLACK[3] with JOB_DEADLINE 1");

  // the ADAPT capture of slot 4 is solved in slot 5
  run_to(m, 6, 1000);
  int negative = 0, positive = 0;
  for (uint32_t j = 0; j < 2; j++)
    for (uint32_t part = 0; part < 2; part++) {
      int32_t v = int32_t(read_signed(env, HLD_SOLVE_WINDOW(j) + 4 * part, 24, "cn[" + num(j) + "]" + (part ? ".im" : ".re")));
      (v < 0 ? negative : positive)++;
    }
  env.check(negative > 0 && positive > 0, "solved vector has " + num(negative) + " negative and " + num(positive) +
                                              " other words, both signs needed");
  uint32_t last_nmse = read_signed(env, HLD_LAST_NMSE(0), 16, "LAST_NMSE[0]");
  env.note("LAST_NMSE " + hld_hex(nmse_low) + " (path 1), " + hld_hex(nmse_high) + " (path 2), " + hld_hex(last_nmse) +
           " (path 0), solved words negative " + num(negative) + ", positive " + num(positive));
  stop_traffic(env);
}

// ============================================================================
// Second SWAP_REQ while one is held by a capture
// ============================================================================
// Path 0 monitors every second slot from slot 0. Every observed beat is
// valid and the path advances in every clock, so the capture ends in clock
// e = 6 + ENG_SETTLE + ENG_OBS_OFFSET + 2047 and a held request is handed
// over in e + 7. With a boundary period of 1 the swap beat is e + 8.
const int64_t kCaptureEnd = kSelectClock + kSettle + kObsOffset + kWindowBeats - 1;
const int64_t kFirstRequest = 400;

void load_bank(HldEnv& env, int p, int32_t gain) {
  env.wr_ok(HLD_DPD_TERM_CFG(p, 0), HLD_TERM_CFG(1, 0, 0));
  for (int i = 0; i < 64; i++) {
    env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(gain) & 0x3FFFF);
    env.wr_ok(HLD_DPD_LUT(p, 0, i), 0);
  }
}

void test_swap_req_held_merge(HldEnv& env) {
  if (!engine_ready(env)) return;
  Engine m(env);
  m.mode[0] = HLD_MODE_MONITOR;
  m.period[0] = 2;
  m.deadline[0] = 2;
  env.obs.setup(false, 120.0);
  start(m);
  env.wr_ok(HLD_BOUNDARY_PERIOD(0), 1);

  auto op = env.post_read(HLD_SAMPLE_INDEX(0));
  env.wait(op);
  const uint32_t base_index = op->rdata;
  const int64_t base_clock = op->ar_hs + 1;
  auto clock_of = [&](uint32_t index) { return base_clock + int64_t(int32_t(index + HLD_DPD_INDEX_OFFSET - base_index)); };

  // second request 3 clocks after the first, the earliest the slave allows, then 4
  const int64_t gaps[] = {3, 4};
  int slot = 2;
  for (int64_t gap : gaps) {
    std::string tag = "second SWAP_REQ " + num(gap) + " clocks after the held one";
    run_to(m, slot - 1, 1000);
    load_bank(env, 0, gap == 3 ? 58982 : 65536);
    uint32_t before = env.rd(HLD_PATH_STATUS(0));
    env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_SWAP_DONE(0));

    int64_t slot_start = m.slot_start(slot);
    auto first = write_at(env, HLD_SWAP_REQ(0), 1, slot_start + kFirstRequest, tag);
    auto second = write_at(env, HLD_SWAP_REQ(0), 1, slot_start + kFirstRequest + gap, tag);
    env.check(first->resp == HLD_RESP_OKAY, tag + ": first request answered " + response_name(first->resp));
    env.check(second->resp == HLD_RESP_OKAY, tag + ": second request answered " + response_name(second->resp));

    // held, so neither armed nor taken before the handover
    run_to(m, slot, kCaptureEnd - 100);
    uint32_t held = env.rd(HLD_PATH_STATUS(0));
    env.check(!(held & HLD_PATH_STATUS_SWAP_ARMED) && ((held ^ before) & HLD_PATH_STATUS_DPD_BANK) == 0,
              tag + ": PATH_STATUS " + hld_hex(held) + " before the handover shows the request armed or taken");

    // one swap at e + 8 and none after it
    run_to(m, slot, kCaptureEnd + 200);
    uint32_t after = env.rd(HLD_PATH_STATUS(0));
    uint32_t swap_index = env.rd(HLD_SWAP_INDEX(0));
    int64_t swap_clock = clock_of(swap_index) - slot_start;
    env.check(((after ^ before) & HLD_PATH_STATUS_DPD_BANK) != 0, tag + ": DPD_BANK did not change after the handover");
    env.check(swap_clock == kCaptureEnd + 8, tag + ": swap beat in slot clock " + num(swap_clock) + ", expected " +
                                                 num(kCaptureEnd + 8));
    env.check((env.rd(HLD_IRQ_RAW) & HLD_IRQ_SWAP_DONE(0)) != 0, tag + ": SWAP_DONE not raised");
    env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_SWAP_DONE(0));
    run_to(m, slot + 1, 500);
    uint32_t later = env.rd(HLD_PATH_STATUS(0));
    env.check(!(later & HLD_PATH_STATUS_SWAP_ARMED) && ((later ^ after) & HLD_PATH_STATUS_DPD_BANK) == 0 &&
                  (env.rd(HLD_IRQ_RAW) & HLD_IRQ_SWAP_DONE(0)) == 0,
              tag + ": a second swap followed, PATH_STATUS " + hld_hex(later));
    env.check(env.rd(HLD_SWAP_INDEX(0)) == swap_index, tag + ": SWAP_INDEX moved after the merged swap");
    env.check((env.rd(HLD_JOB_STATUS(0)) & 0xF) == 1, tag + ": MONITOR job not committed");
    slot += 2;
  }

  // control: a second request while a swap is armed outside a capture is refused
  run_to(m, slot - 1, 1000);
  load_bank(env, 0, 62000);
  int64_t slot_start = m.slot_start(slot - 1);
  write_at(env, HLD_BOUNDARY_PERIOD(0), 4000, slot_start + 2000, "armed control");
  auto first = write_at(env, HLD_SWAP_REQ(0), 1, slot_start + 2100, "armed control");
  auto second = write_at(env, HLD_SWAP_REQ(0), 1, slot_start + 2103, "armed control");
  env.check(first->resp == HLD_RESP_OKAY, "armed control: first request answered " + response_name(first->resp));
  env.check(second->resp == HLD_RESP_SLVERR, "armed control: second request while armed answered " + response_name(second->resp));
  env.check((env.rd(HLD_PATH_STATUS(0)) & HLD_PATH_STATUS_SWAP_ARMED) != 0, "armed control: swap not armed");
  run_to(m, slot - 1, 7000);
  env.check((env.rd(HLD_PATH_STATUS(0)) & HLD_PATH_STATUS_SWAP_ARMED) == 0, "armed control: swap not taken");
  env.note("held requests merged into one swap at slot clock " + num(kCaptureEnd + 8));
  stop_traffic(env);
}

// ============================================================================
// Short resets with a carrier commit pending
// ============================================================================
// commit on path 1 with a full carrier set, returns the clock it was performed
int64_t start_commit(HldEnv& env, uint32_t freq) {
  const int p = 1;
  env.wr_ok(HLD_CFR_THRESH1(p), 9000);
  env.wr_ok(HLD_CFR_THRESH2(p), 8000);
  env.wr_ok(HLD_CAR_CTRL(p, 0), HLD_CAR_CTRL_ENABLE);
  env.wr_ok(HLD_CAR_FREQ(p, 0), freq);
  env.wr_ok(HLD_CAR_WEIGHT(p, 0), 3500);
  for (uint32_t k = 0; k < HLD_PROTO_LEN; k++) env.wr_ok(HLD_CAR_PROTO(p, 0, k), k == 0 ? 32767 : 16000 / (k + 1));
  auto op = env.post_write(HLD_CFR_COMMIT(p), 1);
  env.wait(op);
  env.check(op->resp == HLD_RESP_OKAY, "CFR_COMMIT answered " + response_name(op->resp));

  // still pending before the reset
  auto status = env.post_read(HLD_PATH_STATUS(p), op->perform + 80, true);
  env.wait(status);
  env.check((status->rdata & HLD_PATH_STATUS_COMMIT_PENDING) != 0, "commit not pending 80 clocks after CFR_COMMIT");
  return op->perform;
}

void check_after_rstn(HldEnv& env, const std::string& when) {
  const int p = 1;
  expect_read(env, HLD_PATH_STATUS(p), 0, when + ": PATH_STATUS[1]");
  expect_read(env, HLD_SWITCH_INDEX(p), 0, when + ": SWITCH_INDEX[1]");
  expect_read(env, HLD_CFR_THRESH1(p), 0, when + ": CFR_THRESH1[1]");
  expect_read(env, HLD_CFR_THRESH2(p), 0, when + ": CFR_THRESH2[1]");
  expect_read(env, HLD_CAR_CTRL(p, 0), 0, when + ": CAR_CTRL[1][0]");
  expect_read(env, HLD_CAR_FREQ(p, 0), 0, when + ": CAR_FREQ[1][0]");
  expect_read(env, HLD_CAR_WEIGHT(p, 0), 0, when + ": CAR_WEIGHT[1][0]");
  expect_read(env, HLD_CAR_PROTO(p, 0, 0), 0, when + ": CAR_PROTO[1][0][0]");
  expect_read(env, HLD_BOUNDARY_PERIOD(p), 1, when + ": BOUNDARY_PERIOD[1]");
  expect_read(env, HLD_ENG_NMSE_CEILING, 0xFFFFF600u, when + ": ENG_NMSE_CEILING");
  expect_read(env, HLD_MIN_SLACK(p), 0x7F, when + ": MIN_SLACK[1]");
  expect_read(env, HLD_ENG_SLOT_LEN, 180000, when + ": ENG_SLOT_LEN");

  // the cancelled commit never switches
  env.run(1500);
  uint32_t status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & (HLD_PATH_STATUS_CFR_BANK | HLD_PATH_STATUS_CFR_ACTIVE | HLD_PATH_STATUS_COMMIT_PENDING)) == 0,
            when + ": PATH_STATUS[1] " + hld_hex(status) + " after the cancelled commit");
  env.check((env.rd(HLD_IRQ_RAW) & HLD_IRQ_CFR_SWITCH(p)) == 0, when + ": CFR_SWITCH raised by the cancelled commit");
}

// rst_n low for some clocks, 100 clocks after a commit, then an access in the first clock after it
void rstn_after_commit(HldEnv& env, int clocks, const std::string& when) {
  env.wr_ok(HLD_ENG_SLOT_LEN, 5000);
  env.wr_ok(HLD_BOUNDARY_PERIOD(1), 77);
  int64_t commit = start_commit(env, 3555);
  env.check(env.now() <= commit + 100, when + ": commit set-up took " + num(env.now() - commit) + " clocks");
  env.run(commit + 100 - env.now());
  env.check(env.axi_idle(), when + ": access in flight at the reset");
  env.reset_rstn(clocks);

  int64_t first = env.now();
  auto read = env.post_read(HLD_PATH_STATUS(1), first, true);
  auto write = env.post_write(HLD_BOUNDARY_OFFSET(2), 11, first, true);
  env.wait(read);
  env.wait(write);
  if (env.check(read->ar_hs == first && write->aw_hs == first && write->w_hs == first && write->resp == HLD_RESP_OKAY,
                when + ": access in the first clock after rst_n not accepted in that clock"))
    env.cover("access in the first clock after rst_n");
  env.check((read->rdata & HLD_PATH_STATUS_COMMIT_PENDING) == 0, when + ": commit pending after rst_n");
  expect_read(env, HLD_BOUNDARY_OFFSET(2), 11, when + ": write in the first clock after rst_n");
  env.wr_ok(HLD_BOUNDARY_OFFSET(2), 0);
  check_after_rstn(env, when);
}

void test_reset_one_clock_commit(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = true;
    env.tx[p].gap = 0.0;
    env.dac[p].ready = 1.0;
  }
  env.run(500);
  rstn_after_commit(env, 2, "rst_n of two clocks");
  rstn_after_commit(env, 1, "rst_n of one clock");
  env.run(500);
  stop_traffic(env);
}

// rst_n of one clock in mid-job, with a swap armed, a path held in reset and
// then the engine held in reset
void one_clock_rstn(HldEnv& env, const std::string& when) {
  env.check(env.axi_idle(), when + ": access in flight at the reset");
  env.reset_rstn(1);
  int64_t first = env.now();
  auto read = env.post_read(HLD_MODE(0), first, true);
  auto write = env.post_write(HLD_ENG_SETTLE, 300, first, true);
  env.wait(read);
  env.wait(write);
  if (env.check(read->ar_hs == first && write->aw_hs == first && write->w_hs == first && write->resp == HLD_RESP_OKAY,
                when + ": access in the first clock after rst_n not accepted in that clock"))
    env.cover("access in the first clock after rst_n in mid-job");
  expect_read(env, HLD_ENG_SETTLE, 300, when + ": write in the first clock after rst_n");
  env.wr_ok(HLD_ENG_SETTLE, 256);
  expect_read(env, HLD_CTRL, 0, when + ": CTRL");
  for (int p = 0; p < kPaths; p++) {
    std::string path = "[" + num(p) + "]";
    expect_read(env, HLD_PATH_CTRL(p), 0, when + ": PATH_CTRL" + path);
    expect_read(env, HLD_BOUNDARY_PERIOD(p), 1, when + ": BOUNDARY_PERIOD" + path);
    expect_read(env, HLD_MODE(p), 0, when + ": MODE" + path);
    expect_read(env, HLD_JOB_STATUS(p), 0, when + ": JOB_STATUS" + path);
    expect_read(env, HLD_GAIN_REF(p), 0x8000, when + ": GAIN_REF" + path);
    expect_read(env, HLD_ENG_DELAY(p), 0, when + ": ENG_DELAY" + path);
    expect_read(env, HLD_GOOD_WINDOW(p, 0), 0, when + ": last good vector" + path);
    uint32_t status = env.rd(HLD_PATH_STATUS(p));
    env.check((status & 0xFFF) == 0, when + ": PATH_STATUS" + path + " reads " + hld_hex(status) + " after rst_n");
  }
  expect_read(env, HLD_ENG_SLOT_LEN, 180000, when + ": ENG_SLOT_LEN");
  env.run(3000);
}

void test_reset_one_clock_states(HldEnv& env) {
  if (!engine_ready(env)) return;
  Engine m(env);
  m.num_basis = 2;
  m.mode[0] = HLD_MODE_ADAPT;
  m.mode[1] = HLD_MODE_MONITOR;
  env.obs.setup(false, 120.0);
  env.mark_unhealthy(0);
  start(m);

  // slot 5: capture of path 1, solve and load of path 0
  run_to(m, 4, 20000);
  load_bank(env, 2, 60000);
  env.wr_ok(HLD_BOUNDARY_PERIOD(2), 100000);
  env.wr_ok(HLD_SWAP_REQ(2), 1);
  env.wr_ok(HLD_PATH_CTRL(3), HLD_PATH_CTRL_RESET);
  env.check((env.rd(HLD_PATH_STATUS(2)) & HLD_PATH_STATUS_SWAP_ARMED) != 0, "swap of path 2 not armed");
  run_to(m, 5, 1500);
  one_clock_rstn(env, "rst_n of one clock in mid-capture");

  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.run(200);
  one_clock_rstn(env, "rst_n of one clock in the engine reset");
  stop_traffic(env);
}

// A reset bit written 1 and then 0 with a read posted behind it. The write
// of 0 is performed three clocks after the write of 1, the shortest reset
// that PATH_CTRL and CTRL can give, because the slave has one write
// outstanding. Returns the first clock after the reset, or -1.
int64_t short_reset(HldEnv& env, uint32_t ctrl, uint32_t bit, uint32_t read_addr, const std::string& name) {
  int64_t issue = env.now() + 2;
  auto set = env.post_write(ctrl, bit, issue, true);
  auto clear = env.post_write(ctrl, 0, issue, true);
  auto read = env.post_read(read_addr, issue + 5, true);
  env.wait(set);
  env.wait(clear);
  env.wait(read);
  env.check(set->resp == HLD_RESP_OKAY && clear->resp == HLD_RESP_OKAY, name + " writes refused");
  env.check(clear->perform == set->perform + 3, name + " released " + num(clear->perform - set->perform) +
                                                    " clocks after it was set, 3 planned");
  int64_t first = clear->perform + 1;
  bool in_first = env.check(read->ar_hs == first && read->resp == HLD_RESP_OKAY,
                            "read accepted " + num(read->ar_hs - first) + " clocks from the first clock after the " + name);
  return in_first ? first : -1;
}

void test_reset_short_ctrl(HldEnv& env) {
  const int p = 1;
  env.obs_valid = 1.0;
  for (int q = 0; q < kPaths; q++) {
    env.tx[q].enabled = true;
    env.tx[q].gap = 0.1;
    env.dac[q].ready = 0.9;
  }
  env.run(500);

  // path reset with a commit pending
  int64_t commit = start_commit(env, 2222);
  env.run(commit + 100 - env.now());
  if (short_reset(env, HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET, HLD_SAMPLE_INDEX(p), "path reset") >= 0)
    env.cover("access in the first clock after a path reset");
  uint32_t status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & HLD_PATH_STATUS_COMMIT_PENDING) == 0, "commit pending after the path reset");
  env.run(1500);
  status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & (HLD_PATH_STATUS_CFR_BANK | HLD_PATH_STATUS_CFR_ACTIVE)) == 0,
            "PATH_STATUS " + hld_hex(status) + " shows a switch of the cancelled commit");

  // engine reset in mid-traffic
  env.run(300);
  int64_t first = short_reset(env, HLD_CTRL, HLD_CTRL_ENGINE_RESET, HLD_ENG_SLOT_INDEX, "engine reset");
  if (first >= 0 && env.check(env.obs_taken(first), "observed beat not taken in the first clock after the engine reset"))
    env.cover("access in the first clock after an engine reset");
  expect_read(env, HLD_CTRL, 0, "CTRL after the engine reset");
  env.run(500);
  stop_traffic(env);
}

}  // namespace

void hld_add_register_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"signed_readback",          test_signed_readback,        true,  false, {1}, 400000},
      {"swap_req_held_merge",      test_swap_req_held_merge,    true,  false, {1}, 400000},
      {"reset_one_clock_commit",   test_reset_one_clock_commit, false, true,  {1}, 100000},
      {"reset_short_ctrl",         test_reset_short_ctrl,       false, true,  {1}, 100000},
      {"reset_one_clock_states",   test_reset_one_clock_states, true,  false, {1}, 300000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
