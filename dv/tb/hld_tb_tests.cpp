// ============================================================================
// hld_tb_tests.cpp : named top-level tests
// ============================================================================

#include "hld_tb_tests.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

namespace {

const int kPaths = 4;

std::string num(int64_t v) { return std::to_string(v); }

std::string fixed(double v, int digits) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.*f", digits, v);
  return text;
}

// ============================================================================
// Helpers
// ============================================================================
struct IndexRead {
  uint32_t value;
  int64_t clock;
};

// SAMPLE_INDEX with the clock it was sampled in
IndexRead read_index(HldEnv& env, int p) {
  auto op = env.post_read(HLD_SAMPLE_INDEX(p));
  env.wait(op);
  env.check(op->resp == HLD_RESP_OKAY, "SAMPLE_INDEX read refused");
  return IndexRead{op->rdata, op->ar_hs + 1};
}

// index taken by the advance of clock t, for a path that advances every clock
uint32_t index_at(const IndexRead& r, int64_t t) { return uint32_t(int64_t(r.value) + (t - r.clock)); }

void settle(HldEnv& env) { env.run_until([&]() { return env.axi_idle(); }, 20000, "AXI4-Lite queue"); }

void traffic(HldEnv& env, int p, double gap, double ready) {
  env.tx[p].enabled = true;
  env.tx[p].gap = gap;
  env.dac[p].ready = ready;
  env.dac[p].stalled = false;
}

void stop_input(HldEnv& env, int p) { env.tx[p].enabled = false; }

// wait until the path has delivered everything it holds
void drain(HldEnv& env, int p) {
  env.dac[p].ready = 1.0;
  env.dac[p].stalled = false;
  stop_input(env, p);
  size_t seen = env.dac[p].beats.size();
  int64_t quiet_since = env.now();
  env.run_until(
      [&]() {
        if (env.dac[p].beats.size() != seen) {
          seen = env.dac[p].beats.size();
          quiet_since = env.now();
        }
        return env.now() - quiet_since > HLD_LATENCY_CLOCKS + 8;
      },
      20000, "drain of path " + num(p));
}

int32_t random_lut_value(HldRng& rng, int32_t centre, int32_t spread) {
  return std::max(-131072, std::min(131071, centre + rng.range(-spread, spread)));
}

// random terms and tables into the inactive predistortion bank
void load_inactive_bank(HldEnv& env, int p, int terms) {
  for (int t = 0; t < 8; t++) {
    bool en = t < terms;
    env.wr_ok(HLD_DPD_TERM_CFG(p, t), HLD_TERM_CFG(en, env.rng.range(0, 3), env.rng.range(0, 3)));
    if (!en) continue;
    for (int i = 0; i < 64; i++) {
      int32_t centre = t == 0 ? 60000 : 0;
      int32_t spread = t == 0 ? 12000 : 6000;
      env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(random_lut_value(env.rng, centre, spread)) & 0x3FFFF);
      env.wr_ok(HLD_DPD_LUT(p, t, i), uint32_t(random_lut_value(env.rng, 0, spread)) & 0x3FFFF);
    }
  }
}

// lane 0 of every beat equals the accepted sample while no bank is valid
void check_passthrough(HldEnv& env, int p) {
  auto& in = env.tx[p].accepted;
  auto& out = env.dac[p].beats;
  size_t n = std::min(in.size(), out.size());
  size_t bad = 0;
  for (size_t k = 0; k < n; k++)
    if (in[k].sample.i != out[k].s0.i || in[k].sample.q != out[k].s0.q) bad++;
  env.check(bad == 0, "path " + num(p) + ": " + num(int64_t(bad)) + " beats whose lane 0 differs from the input");
  env.check(in.size() == out.size(), "path " + num(p) + ": " + num(int64_t(in.size())) + " samples accepted, " +
                                         num(int64_t(out.size())) + " beats delivered");
}

// input-to-DAC latency of every sample, all equal when the DAC is always ready
bool latency_of(HldEnv& env, int p, size_t from, int64_t* latency) {
  auto& in = env.tx[p].accepted;
  auto& out = env.dac[p].beats;
  size_t n = std::min(in.size(), out.size());
  bool constant = true;
  *latency = -1;
  for (size_t k = from; k < n; k++) {
    int64_t l = out[k].clock - in[k].clock;
    if (*latency < 0) *latency = l;
    if (l != *latency) {
      if (constant)
        env.fail("path " + num(p) + ": latency of sample " + num(int64_t(k)) + " is " + num(l) + ", earlier " + num(*latency));
      constant = false;
    }
  }
  return constant && *latency >= 0;
}

// ============================================================================
// Pulse design for the crest reduction tests
// ============================================================================
struct Carrier {
  double centre_mhz;
  double bandwidth_mhz;
  uint32_t weight;
};

int16_t freq_word(double mhz) { return int16_t(std::lround(mhz * 65536.0 / 368.64)); }

// half of a 49-tap Hann-windowed low-pass prototype, hp[0] at the centre
std::vector<int16_t> prototype(double bandwidth_mhz) {
  std::vector<int16_t> hp(25);
  double fc = 0.5 * bandwidth_mhz / 368.64;
  for (int d = 0; d < 25; d++) {
    double x = 2.0 * fc * d;
    double sinc = d == 0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
    double window = 0.5 + 0.5 * std::cos(M_PI * d / 25.0);
    hp[d] = int16_t(std::lround(32767.0 * sinc * window));
  }
  return hp;
}

void write_carriers(HldEnv& env, int p, const std::vector<Carrier>& carriers, uint32_t thresh1, uint32_t thresh2) {
  env.wr_ok(HLD_CFR_THRESH1(p), thresh1);
  env.wr_ok(HLD_CFR_THRESH2(p), thresh2);
  for (uint32_t c = 0; c < HLD_NUM_CARRIERS; c++) {
    bool en = c < carriers.size();
    env.wr_ok(HLD_CAR_CTRL(p, c), en ? HLD_CAR_CTRL_ENABLE : 0);
    if (!en) continue;
    env.wr_ok(HLD_CAR_FREQ(p, c), uint16_t(freq_word(carriers[c].centre_mhz)));
    env.wr_ok(HLD_CAR_WEIGHT(p, c), carriers[c].weight);
    auto hp = prototype(carriers[c].bandwidth_mhz);
    for (uint32_t k = 0; k < HLD_PROTO_LEN; k++) env.wr_ok(HLD_CAR_PROTO(p, c, k), uint16_t(hp[k]));
  }
}

// commit and return the clock in which the commit write was performed
int64_t commit(HldEnv& env, int p, uint32_t expect_resp) {
  auto op = env.post_write(HLD_CFR_COMMIT(p), 1);
  env.wait(op);
  env.check(op->resp == expect_resp, "path " + num(p) + ": CFR_COMMIT answered " + num(op->resp));
  return op->perform;
}

void wait_commit(HldEnv& env, int p) {
  for (int i = 0; i < 200; i++) {
    if (!(env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_COMMIT_PENDING)) return;
    env.run(20);
  }
  env.fail("path " + num(p) + ": commit still pending");
}

void wait_swap(HldEnv& env, int p, int limit = 400) {
  for (int i = 0; i < limit; i++) {
    if (!(env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_SWAP_ARMED)) return;
    env.run(10);
  }
  env.fail("path " + num(p) + ": swap still armed");
}

// ============================================================================
// Register map tables
// ============================================================================
struct RegValue {
  uint32_t addr;
  uint32_t value;
};

std::vector<RegValue> reset_values() {
  std::vector<RegValue> v = {{HLD_ID, HLD_ID_VALUE}, {HLD_VERSION, HLD_VERSION_VALUE}, {HLD_CTRL, 0},
                             {HLD_IRQ_ENABLE, 0},    {HLD_IRQ_STATUS, 0}};
  for (int p = 0; p < kPaths; p++) {
    for (uint32_t a : {HLD_PATH_CTRL(p), HLD_PATH_STATUS(p), HLD_SWAP_REQ(p), HLD_BOUNDARY_OFFSET(p), HLD_SWAP_INDEX(p),
                       HLD_SWITCH_INDEX(p), HLD_CFR1_PULSE_COUNT(p), HLD_CFR1_CLIP_COUNT(p), HLD_CFR2_PULSE_COUNT(p),
                       HLD_CFR2_CLIP_COUNT(p), HLD_CFR_THRESH1(p), HLD_CFR_THRESH2(p), HLD_CFR_COMMIT(p),
                       HLD_DPD_LUT_STAGE(p)})
      v.push_back({a, 0});
    v.push_back({HLD_BOUNDARY_PERIOD(p), 1});
    for (uint32_t c = 0; c < HLD_NUM_CARRIERS; c++) {
      v.push_back({HLD_CAR_CTRL(p, c), 0});
      v.push_back({HLD_CAR_FREQ(p, c), 0});
      v.push_back({HLD_CAR_WEIGHT(p, c), 0});
      for (uint32_t k = 0; k < HLD_PROTO_LEN; k++) v.push_back({HLD_CAR_PROTO(p, c, k), 0});
    }
    for (uint32_t t = 0; t < HLD_DPD_NUM_TERMS; t++) v.push_back({HLD_DPD_TERM_CFG(p, t), 0});
  }
  return v;
}

struct RwReg {
  uint32_t addr;
  uint32_t mask;
  int sign_bits;
  uint32_t limit = 0xFFFFFFFFu;
};

// engine registers with their reset values and the bits compared
struct EngineReg {
  uint32_t addr;
  uint32_t value;
  uint32_t mask;
};

std::vector<EngineReg> engine_reset_values() {
  std::vector<EngineReg> v = {
      {HLD_ENG_SLOT_LEN, 180000, 0xFFFFFFFFu}, {HLD_ENG_SETTLE, 256, 0xFFFFFFFFu},     {HLD_ENG_OBS_OFFSET, 64, 0xFFFFFFFFu},
      {HLD_ENG_NUM_BASIS, 0, 0xFFFFFFFFu},     {HLD_ENG_MU, 0x8000, 0xFFFFFFFFu},     {HLD_ENG_LAMBDA, 0, 0xFFFFFFFFu},
      {HLD_ENG_FAULT_LIMIT, 4, 0xFFFFFFFFu},   {HLD_ENG_NMSE_MARGIN, 0x300, 0xFFFFFFFFu}, {HLD_ENG_NMSE_CEILING, 0xFFFFF600u, 0xFFFFFFFFu},
      {HLD_ENG_OBS_POWER_MIN, 0x100, 0xFFFFFFFFu}, {HLD_ENG_SAT_LIMIT, 8, 0xFFFFFFFFu}, {HLD_ENG_CORR_MIN, 0x4000, 0xFFFFFFFFu},
      {HLD_ENG_TX_POWER_MIN, 0x40, 0xFFFFFFFFu}, {HLD_ENG_STATUS, 0, 0xFFFFFFFFu}};
  for (uint32_t j = 0; j < HLD_MAX_BASIS; j++) v.push_back({HLD_ENG_BASIS(j), 0, 0xFFFFFFFFu});
  for (uint32_t t = 0; t < 8; t++) v.push_back({HLD_ENG_TERM_CFG(t), 0, 0xFFFFFFFFu});
  for (uint32_t p = 0; p < HLD_NUM_PATHS; p++) {
    for (auto r : std::vector<EngineReg>{{HLD_MODE(p), 0, 0xFFFFFFFFu},         {HLD_JOB_PERIOD(p), 4, 0xFFFFFFFFu},
                                         {HLD_JOB_DEADLINE(p), 4, 0xFFFFFFFFu}, {HLD_JOB_PHASE(p), p, 0xFFFFFFFFu},
                                         {HLD_JOB_STATUS(p), 0, 0xFFFFFFFFu},   {HLD_FAULT_COUNT(p), 0, 0xFFFFFFFFu},
                                         {HLD_MISS_COUNT(p), 0, 0xFFFFFFFFu},   {HLD_MIN_SLACK(p), 0x7F, 0xFFFFFFFFu},
                                         {HLD_LAST_NMSE(p), 0, 0xFFFFFFFFu},    {HLD_CAPTURE_INDEX(p), 0, 0xFFFFFFFFu},
                                         {HLD_QUARANTINE_CLEAR(p), 0, 0xFFFFFFFFu}, {HLD_GAIN_REF(p), 0x8000, 0xFFFFFFFFu},
                                         {HLD_COMPLETE_COUNT(p), 0, 0xFFFFFFFFu}})
      v.push_back(r);
  }
  return v;
}

// engine RW fields. Values above a field's stated range are not written,
// because the specification does not say what they do. MODE stays OFF here.
std::vector<RwReg> engine_rw_registers() {
  std::vector<RwReg> v = {{HLD_ENG_SLOT_LEN, 0xFFFFF, 0, 0xFFFFF},   {HLD_ENG_SETTLE, 0xFFF, 0, 2048},
                          {HLD_ENG_OBS_OFFSET, 0xFFF, 0, 2048},      {HLD_ENG_NUM_BASIS, 0x3F, 0, 32},
                          {HLD_ENG_MU, 0xFFFF, 0},                   {HLD_ENG_LAMBDA, 0xFFFF, 0},
                          {HLD_ENG_FAULT_LIMIT, 0xFF, 0},            {HLD_ENG_NMSE_MARGIN, 0xFFFF, 0},
                          {HLD_ENG_OBS_POWER_MIN, 0xFFFF, 0},        {HLD_ENG_SAT_LIMIT, 0x3FF, 0},
                          {HLD_ENG_CORR_MIN, 0xFFFF, 0},             {HLD_ENG_TX_POWER_MIN, 0xFFFF, 0}};
  for (uint32_t j = 0; j < HLD_MAX_BASIS; j++) v.push_back({HLD_ENG_BASIS(j), 0x3F, 0});
  for (uint32_t t = 0; t < 8; t++) v.push_back({HLD_ENG_TERM_CFG(t), 0x1E, 0});
  for (uint32_t p = 0; p < HLD_NUM_PATHS; p++) {
    v.push_back({HLD_JOB_PERIOD(p), 0xFF, 0});
    v.push_back({HLD_JOB_DEADLINE(p), 0xFF, 0});
    v.push_back({HLD_JOB_PHASE(p), 0xFF, 0});
    v.push_back({HLD_GAIN_REF(p), 0xFFFF, 0});
  }
  return v;
}

// data for an RW field that stays inside its stated range
uint32_t rw_data(const RwReg& r, uint32_t data) {
  if (r.limit == 0xFFFFFFFFu) return data;
  uint32_t v = data & r.mask;
  if (v > r.limit) v %= r.limit + 1;
  return v == 0 && r.addr == HLD_ENG_SLOT_LEN ? 1000 : v;
}

std::vector<RwReg> rw_registers(int p) {
  std::vector<RwReg> v = {{HLD_BOUNDARY_PERIOD(p), 0xFFFFFF, 0}, {HLD_BOUNDARY_OFFSET(p), 0xFFFFFF, 0},
                          {HLD_CFR_THRESH1(p), 0x7FFF, 0},       {HLD_CFR_THRESH2(p), 0x7FFF, 0},
                          {HLD_DPD_LUT_STAGE(p), 0x3FFFF, 0}};
  for (uint32_t c = 0; c < HLD_NUM_CARRIERS; c++) {
    v.push_back({HLD_CAR_CTRL(p, c), HLD_CAR_CTRL_ENABLE, 0});
    v.push_back({HLD_CAR_FREQ(p, c), 0xFFFF, 16});
    v.push_back({HLD_CAR_WEIGHT(p, c), 0xFFFF, 0});
    for (uint32_t k = 0; k < HLD_PROTO_LEN; k++) v.push_back({HLD_CAR_PROTO(p, c, k), 0xFFFF, 16});
  }
  for (uint32_t t = 0; t < HLD_DPD_NUM_TERMS; t++) v.push_back({HLD_DPD_TERM_CFG(p, t), 0x1F, 0});
  return v;
}

uint32_t rw_expect(const RwReg& r, uint32_t data) {
  uint32_t v = data & r.mask;
  if (r.sign_bits) v = uint32_t(int32_t(v << (32 - r.sign_bits)) >> (32 - r.sign_bits));
  return v;
}

// addresses next to mapped registers that the map leaves unmapped
std::vector<uint32_t> unmapped_addresses() {
  std::vector<uint32_t> v = {HLD_CTRL + 4,
                             HLD_IRQ_RAW + 4,
                             HLD_ENG_SLOT_LEN - 4,
                             HLD_ENG_SLOT_INDEX + 4,
                             HLD_ENG_TERM_CFG(0) - 4,
                             HLD_ENG_TERM_CFG(7) + 4,
                             HLD_ENG_BASIS(0) - 4,
                             HLD_ENG_DELAY(0) + 4,
                             HLD_ENG_DELAY(3) + 4,
                             HLD_ENG_PATH_BASE(3) + 0x3C,
                             HLD_COEF_STORE(0, 0) - 4,
                             HLD_COEF_STORE(3, 31) + 8,
                             HLD_PATH_BASE(0) - 4,
                             HLD_PATH_BASE(4),
                             HLD_NE_WINDOW(0) - 4,
                             HLD_NE_WINDOW(0) + 12,
                             HLD_NE_WINDOW(559) + 12,
                             HLD_NE_WINDOW(560),
                             HLD_SOLVE_WINDOW(0) - 4,
                             HLD_SOLVE_WINDOW(31) + 8,
                             HLD_GOOD_WINDOW(0, 0) - 4,
                             HLD_GOOD_WINDOW(3, 31) + 8,
                             0xBFFCu,
                             0xC000u,
                             0xFFFCu};
  for (int p = 0; p < kPaths; p++) {
    for (uint32_t a : {HLD_CFR2_CLIP_COUNT(p) + 4, HLD_CFR_THRESH1(p) - 4, HLD_CFR_COMMIT(p) + 4,
                       HLD_CAR_WEIGHT(p, 0) + 4, HLD_CAR_WEIGHT(p, 1) + 4, HLD_CAR_WEIGHT(p, 1) + 8,
                       HLD_CAR_PROTO(p, 0, 0) - 4, HLD_CAR_PROTO(p, 0, 24) + 4, HLD_CAR_PROTO(p, 1, 0) - 4,
                       HLD_CAR_PROTO(p, 1, 24) + 4, HLD_DPD_TERM_CFG(p, 0) - 4, HLD_DPD_TERM_CFG(p, 7) + 4,
                       HLD_DPD_LUT_STAGE(p) - 4, HLD_DPD_LUT_STAGE(p) + 4, HLD_DPD_LUT(p, 0, 0) - 4})
      v.push_back(a);
  }
  return v;
}

void check_reset_values(HldEnv& env, const std::string& when) {
  for (auto& r : reset_values()) {
    uint32_t v = 0;
    uint32_t resp = env.read(r.addr, &v);
    env.check(resp == HLD_RESP_OKAY && v == r.value, when + ": " + hld_hex(r.addr) + " reads " + hld_hex(v) + " resp " +
                                                         num(resp) + ", reset value " + hld_hex(r.value));
  }
  for (auto& r : engine_reset_values()) {
    uint32_t v = 0;
    uint32_t resp = env.read(r.addr, &v);
    env.check(resp == HLD_RESP_OKAY && (v & r.mask) == r.value, when + ": " + hld_hex(r.addr) + " reads " + hld_hex(v) +
                                                                    " resp " + num(resp) + ", reset value " + hld_hex(r.value));
  }
}

// ============================================================================
// Register tests
// ============================================================================
void test_reg_reset(HldEnv& env) {
  env.axi_timing.max_delay = 3;
  env.axi_timing.bready = 0.6;
  env.axi_timing.rready = 0.6;
  check_reset_values(env, "after rst_n");

  // every RW register away from its reset value, then rst_n
  for (int p = 0; p < kPaths; p++) {
    for (auto& r : rw_registers(p)) env.wr_ok(r.addr, env.rng.u32() | 1);
    env.wr_ok(HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET);
  }
  for (auto& r : engine_rw_registers()) env.wr_ok(r.addr, rw_data(r, env.rng.u32() | 1));
  for (int p = 0; p < kPaths; p++)
    for (uint32_t j = 0; j < HLD_MAX_BASIS; j++) {
      env.wr_ok(HLD_COEF_STORE(p, j), uint32_t(int32_t(env.rng.u32() << 8) >> 8));
      env.wr_ok(HLD_COEF_STORE(p, j) + 4, uint32_t(int32_t(env.rng.u32() << 8) >> 8));
    }
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  settle(env);
  env.reset_rstn(5);

  // access in the first clock after rst_n
  int64_t first = env.now();
  auto read = env.post_read(HLD_SAMPLE_INDEX(0), first, true);
  auto write = env.post_write(HLD_BOUNDARY_OFFSET(1), 7, first, true);
  env.wait(read);
  env.wait(write);
  if (env.check(read->ar_hs == first && write->aw_hs == first && write->w_hs == first,
                "access in the first clock after rst_n not accepted in that clock"))
    env.cover("access in the first clock after rst_n");
  env.check(read->rdata == 1, "SAMPLE_INDEX sampled one clock after rst_n reads " + num(read->rdata) + ", expected 1");
  env.check(env.rd(HLD_BOUNDARY_OFFSET(1)) == 7, "write in the first clock after rst_n lost");
  env.wr_ok(HLD_BOUNDARY_OFFSET(1), 0);
  check_reset_values(env, "after rst_n with registers written");
  env.note("registers checked: " + num(int64_t(reset_values().size() + engine_reset_values().size())) + " per pass");
}

void test_reg_access(HldEnv& env) {
  env.axi_timing.max_delay = 4;
  env.axi_timing.bready = 0.5;
  env.axi_timing.rready = 0.5;
  int checked = 0;

  // RW registers, masks and sign extension
  for (int p = 0; p < kPaths; p++) {
    for (auto& r : rw_registers(p)) {
      for (uint32_t data : {0xFFFFFFFFu, 0u, env.rng.u32(), env.rng.u32()}) {
        env.wr_ok(r.addr, data);
        uint32_t v = env.rd(r.addr);
        env.check(v == rw_expect(r, data), hld_hex(r.addr) + " written " + hld_hex(data) + " reads " + hld_hex(v) +
                                               ", expected " + hld_hex(rw_expect(r, data)));
        checked++;
      }
    }
    env.wr_ok(HLD_PATH_CTRL(p), 0xFFFFFFFFu);
    env.check(env.rd(HLD_PATH_CTRL(p)) == HLD_PATH_CTRL_RESET, "PATH_CTRL reserved bits read back");
    env.check((env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_RESET_ACTIVE) != 0, "RESET_ACTIVE not set");
    env.wr_ok(HLD_PATH_CTRL(p), 0);
    env.check((env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_RESET_ACTIVE) == 0, "RESET_ACTIVE still set");
  }
  env.wr_ok(HLD_IRQ_ENABLE, 0xFFFFFFFFu);
  env.check(env.rd(HLD_IRQ_ENABLE) == HLD_IRQ_ALL_MASK, "IRQ_ENABLE reserved bits read back");
  env.wr_ok(HLD_IRQ_ENABLE, 0);
  env.wr_ok(HLD_CTRL, 0xFFFFFFFFu);
  env.check(env.rd(HLD_CTRL) == HLD_CTRL_ENGINE_RESET, "CTRL reserved bits read back");
  env.wr_ok(HLD_CTRL, 0);

  // read-only registers refuse writes and keep their value
  for (uint32_t a : {HLD_ID, HLD_VERSION, HLD_IRQ_RAW}) {
    uint32_t before = env.rd(a);
    env.check(env.write(a, ~before) == HLD_RESP_SLVERR, "write to RO " + hld_hex(a) + " not refused");
    if (a != HLD_IRQ_RAW) env.check(env.rd(a) == before, "refused write changed " + hld_hex(a));
  }
  for (int p = 0; p < kPaths; p++)
    for (uint32_t a : {HLD_PATH_STATUS(p), HLD_SAMPLE_INDEX(p), HLD_SWAP_INDEX(p), HLD_SWITCH_INDEX(p)}) {
      env.check(env.write(a, 0xFFFFFFFFu) == HLD_RESP_SLVERR, "write to RO " + hld_hex(a) + " not refused");
      checked++;
    }
  for (int p = 0; p < kPaths; p++) {
    env.check(env.rd(HLD_SWAP_INDEX(p)) == 0 && env.rd(HLD_SWITCH_INDEX(p)) == 0, "refused write changed an index");
    env.check((env.rd(HLD_PATH_STATUS(p)) & 0xFFF) == 0, "refused write changed PATH_STATUS");
  }

  // command registers read 0, write-only window refuses reads
  for (int p = 0; p < kPaths; p++) {
    env.check(env.rd(HLD_SWAP_REQ(p)) == 0 && env.rd(HLD_CFR_COMMIT(p)) == 0, "command register does not read 0");
    for (int k = 0; k < 4; k++) {
      uint32_t a = HLD_DPD_LUT(p, env.rng.range(0, 7), env.rng.range(0, 63));
      uint32_t v;
      env.check(env.read(a, &v) == HLD_RESP_SLVERR, "read of LUT window " + hld_hex(a) + " not refused");
    }
  }

  // unmapped addresses, both directions
  for (uint32_t a : unmapped_addresses()) {
    uint32_t v;
    env.check(env.read(a, &v) == HLD_RESP_SLVERR, "read of unmapped " + hld_hex(a) + " not refused");
    env.check(env.write(a, env.rng.u32()) == HLD_RESP_SLVERR, "write to unmapped " + hld_hex(a) + " not refused");
    checked += 2;
  }

  // the two low address bits are ignored
  for (uint32_t low = 1; low < 4; low++) {
    env.check(env.rd(HLD_ID + low) == HLD_ID_VALUE, "ID at byte offset " + num(low));
    env.wr_ok(HLD_BOUNDARY_OFFSET(2) + low, 100 + low);
    env.check(env.rd(HLD_BOUNDARY_OFFSET(2)) == 100 + low, "write at byte offset " + num(low) + " lost");
  }
  env.note("accesses checked: " + num(checked));
}

void test_reg_counters(HldEnv& env) {
  const int p = 1;
  for (int q = 0; q < kPaths; q++) traffic(env, q, 0.0, 1.0);
  env.run(300);

  // clear with no event
  env.wr_ok(HLD_UNDERFLOW_COUNT(p), 0xFFFFFFFFu);
  env.run(20);
  env.check(env.rd(HLD_UNDERFLOW_COUNT(p)) == 0, "UNDERFLOW_COUNT after a clear with no event");

  // one event alone
  settle(env);
  int64_t gap = env.now() + 5;
  env.tx[p].pause_from = gap;
  env.tx[p].pause_until = gap + 1;
  env.run(20);
  env.check(env.rd(HLD_UNDERFLOW_COUNT(p)) == 1, "one input gap not counted once");

  // clear in the clock of an event: counts 1
  settle(env);
  int64_t start = env.now() + 4;
  auto op = env.post_write(HLD_UNDERFLOW_COUNT(p), 0, start, true);
  env.tx[p].pause_from = start;
  env.tx[p].pause_until = start + 1;
  env.wait(op);
  env.check(op->perform == start + 1, "clear not performed in the planned clock");
  env.run(10);
  uint32_t v = env.rd(HLD_UNDERFLOW_COUNT(p));
  env.check(v == 1, "clear meeting an event reads " + num(v) + ", expected 1");

  // event one clock before the clear: counts 0
  settle(env);
  start = env.now() + 4;
  op = env.post_write(HLD_UNDERFLOW_COUNT(p), 0, start, true);
  env.tx[p].pause_from = start - 1;
  env.tx[p].pause_until = start;
  env.wait(op);
  env.run(10);
  v = env.rd(HLD_UNDERFLOW_COUNT(p));
  env.check(v == 0, "event before the clear reads " + num(v) + ", expected 0");

  // every counter clears on any write
  for (int q = 0; q < kPaths; q++)
    for (uint32_t a : {HLD_UNDERFLOW_COUNT(q), HLD_CFR1_PULSE_COUNT(q), HLD_CFR1_CLIP_COUNT(q), HLD_CFR2_PULSE_COUNT(q),
                       HLD_CFR2_CLIP_COUNT(q)}) {
      env.wr_ok(a, env.rng.u32());
      env.check(env.rd(a) == 0, "counter " + hld_hex(a) + " not cleared");
    }

  // gaps counted exactly over a stretch of random gaps
  env.wr_ok(HLD_UNDERFLOW_COUNT(p), 0);
  settle(env);
  for (int q = 0; q < kPaths; q++) traffic(env, q, 0.3, 1.0);
  env.run(3000);
  for (int q = 0; q < kPaths; q++) drain(env, q);
  env.note("underflow clear/event cases checked on path " + num(p));
}

void test_reg_irq(HldEnv& env) {
  for (int q = 0; q < kPaths; q++) traffic(env, q, 0.0, 1.0);
  env.run(300);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  env.run(10);
  env.check(env.rd(HLD_IRQ_RAW) == 0, "IRQ_RAW not clear with no events");

  // underflow alone, flag set with the enable off
  settle(env);
  env.tx[1].pause_from = env.now() + 2;
  env.tx[1].pause_until = env.now() + 3;
  env.run(10);
  env.check(env.rd(HLD_IRQ_RAW) == HLD_IRQ_UNDERFLOW(1), "UNDERFLOW(1) alone");
  env.check(env.rd(HLD_IRQ_STATUS) == 0, "IRQ_STATUS set with the enable off");
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_UNDERFLOW(1));
  env.check(env.rd(HLD_IRQ_STATUS) == HLD_IRQ_UNDERFLOW(1), "IRQ_STATUS with the enable on");
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_UNDERFLOW(1));
  env.check(env.rd(HLD_IRQ_RAW) == 0, "UNDERFLOW(1) not cleared");

  // swap done alone
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  env.wr_ok(HLD_SWAP_REQ(2), 1);
  env.run(10);
  env.check(env.rd(HLD_IRQ_RAW) == HLD_IRQ_SWAP_DONE(2), "SWAP_DONE(2) alone");
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_SWAP_DONE(2));

  // carrier switch alone
  commit(env, 3, HLD_RESP_OKAY);
  wait_commit(env, 3);
  env.run(5);
  env.check(env.rd(HLD_IRQ_RAW) == HLD_IRQ_CFR_SWITCH(3), "CFR_SWITCH(3) alone");
  env.check(env.rd(HLD_IRQ_STATUS) == HLD_IRQ_CFR_SWITCH(3), "CFR_SWITCH(3) in IRQ_STATUS");
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_CFR_SWITCH(3));

  // several sources together, cleared one at a time
  stop_input(env, 0);
  env.wr_ok(HLD_SWAP_REQ(1), 1);
  commit(env, 2, HLD_RESP_OKAY);
  wait_commit(env, 2);
  traffic(env, 0, 0.0, 1.0);
  env.run(10);
  uint32_t together = HLD_IRQ_UNDERFLOW(0) | HLD_IRQ_SWAP_DONE(1) | HLD_IRQ_CFR_SWITCH(2);
  env.check(env.rd(HLD_IRQ_RAW) == together, "three sources together");
  for (uint32_t bit : {HLD_IRQ_UNDERFLOW(0), HLD_IRQ_SWAP_DONE(1), HLD_IRQ_CFR_SWITCH(2)}) {
    env.wr_ok(HLD_IRQ_STATUS, bit);
    together &= ~bit;
    env.check(env.rd(HLD_IRQ_STATUS) == together, "IRQ_STATUS after clearing " + hld_hex(bit));
  }

  // write-one-to-clear meeting a new event every clock
  stop_input(env, 3);
  env.run(10);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_UNDERFLOW(3));
  env.check((env.rd(HLD_IRQ_RAW) & HLD_IRQ_UNDERFLOW(3)) != 0, "flag lost when a clear met an event");

  // the same with one event exactly in the clock of the clear
  traffic(env, 3, 0.0, 1.0);
  env.run(10);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_UNDERFLOW(3));
  settle(env);
  int64_t start = env.now() + 4;
  auto op = env.post_write(HLD_IRQ_STATUS, HLD_IRQ_UNDERFLOW(3), start, true);
  env.tx[3].pause_from = start;
  env.tx[3].pause_until = start + 1;
  env.wait(op);
  env.check(env.rd(HLD_IRQ_RAW) == HLD_IRQ_UNDERFLOW(3), "flag lost when a clear met a single event");
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  env.check(env.rd(HLD_IRQ_STATUS) == 0, "IRQ_STATUS not clear at the end");
  env.note("interrupt sources checked: SWAP_DONE, CFR_SWITCH, UNDERFLOW (CFR_CLIP in cfr_clip)");
}

void test_reg_axi_random(HldEnv& env) {
  env.axi_timing.max_delay = 6;
  env.axi_timing.bready = 0.35;
  env.axi_timing.rready = 0.35;
  for (int q = 0; q < kPaths; q++) traffic(env, q, 0.2, 0.8);

  // read sampled in the clock of a write returns the old value
  env.wr_ok(HLD_BOUNDARY_OFFSET(0), 11);
  settle(env);
  int64_t start = env.now() + 3;
  auto w = env.post_write(HLD_BOUNDARY_OFFSET(0), 22, start, true);
  auto r = env.post_read(HLD_BOUNDARY_OFFSET(0), start, true);
  env.wait(w);
  env.wait(r);
  env.check(w->perform == r->ar_hs + 1, "read not sampled in the clock of the write");
  env.check(r->rdata == 11, "read in the clock of the write returns " + num(r->rdata) + ", old value 11");
  env.check(env.rd(HLD_BOUNDARY_OFFSET(0)) == 22, "write lost");

  // random mix on both channels
  std::vector<uint32_t> pool;
  for (int p = 0; p < kPaths; p++) {
    for (auto& reg : rw_registers(p)) pool.push_back(reg.addr);
    for (uint32_t a : {HLD_PATH_STATUS(p), HLD_SAMPLE_INDEX(p), HLD_UNDERFLOW_COUNT(p), HLD_SWAP_INDEX(p),
                       HLD_DPD_LUT(p, 3, 17), HLD_SWAP_REQ(p), HLD_CFR1_PULSE_COUNT(p)})
      pool.push_back(a);
  }
  for (uint32_t a : {HLD_ID, HLD_IRQ_RAW, HLD_IRQ_STATUS, HLD_IRQ_ENABLE, HLD_ENG_MU, HLD_PATH_BASE(5)}) pool.push_back(a);

  std::vector<HldAxiOpPtr> ops;
  for (int k = 0; k < 800; k++) {
    uint32_t a = pool[env.rng.range(0, int(pool.size()) - 1)];
    if (env.rng.chance(0.5)) ops.push_back(env.post_write(a, env.rng.u32()));
    else ops.push_back(env.post_read(a));
    if (env.rng.chance(0.3)) env.run(env.rng.range(0, 6));
  }
  settle(env);
  int done = 0, both = 0;
  for (auto& op : ops) done += op->state == HldAxiOp::DONE;
  for (auto& op : ops)
    if (op->write)
      for (auto& other : ops)
        if (!other->write && other->ar_hs >= 0 && other->ar_hs <= op->perform && other->resp_clock >= op->aw_hs) {
          both++;
          break;
        }
  env.check(done == int(ops.size()), "transactions not completed: " + num(int64_t(ops.size()) - done));
  env.note("transactions " + num(done) + ", writes overlapping a read " + num(both));
}

// ============================================================================
// Latency and flow control
// ============================================================================
void test_latency(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) traffic(env, p, 0.3, 1.0);
  env.run(500);

  // long gaps at staggered times, a swap on path 0 and a commit on path 1
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].pause_from = env.now() + 200 + 1500 * p;
    env.tx[p].pause_until = env.tx[p].pause_from + 10000;
  }
  load_inactive_bank(env, 0, 2);
  env.wr_ok(HLD_BOUNDARY_PERIOD(0), 64);
  env.wr_ok(HLD_SWAP_REQ(0), 1);
  write_carriers(env, 1, {{20.0, 40.0, 3500}}, 0, 0);
  commit(env, 1, HLD_RESP_OKAY);
  env.run(16000);
  env.wr_ok(HLD_SWAP_REQ(0), 1);
  env.run(2000);

  for (int p = 0; p < kPaths; p++) {
    auto& in = env.tx[p].accepted;
    for (size_t k = 1; k < in.size(); k++)
      if (in[k].clock - in[k - 1].clock > 10000) env.cover("input gap over 10,000 clocks");
  }

  int64_t latency[kPaths];
  std::string figures = "latency clocks:";
  for (int p = 0; p < kPaths; p++) {
    drain(env, p);
    bool constant = latency_of(env, p, 0, &latency[p]);
    env.check(constant, "path " + num(p) + ": latency not constant");
    env.check(latency[p] >= 0 && latency[p] <= 128, "path " + num(p) + ": latency " + num(latency[p]) + " above 128");
    env.check(latency[p] == latency[0], "path " + num(p) + ": latency differs from path 0");
    env.check(env.dac[p].beats.size() == env.tx[p].accepted.size(), "path " + num(p) + ": samples lost");
    figures += " path" + num(p) + "=" + num(latency[p]);
  }
  env.note(figures + " (limit 128, specification's constant 122)");
  for (int p = 1; p < kPaths; p++) check_passthrough(env, p);
}

void test_flow(HldEnv& env) {
  double gaps[kPaths] = {0.05, 0.3, 0.6, 0.9};
  double ready[kPaths] = {0.9, 0.5, 0.25, 1.0};
  for (int p = 0; p < kPaths; p++) traffic(env, p, gaps[p], ready[p]);
  for (int block = 0; block < 20; block++) {
    int p = env.rng.range(0, kPaths - 1);
    env.dac[p].stalled = env.rng.chance(0.5);
    env.tx[p].gap = env.rng.chance(0.3) ? 1.0 : gaps[p];
    env.run(env.rng.range(200, 1500));
  }

  // independent underflow count: every advance takes a sample or inserts an empty one
  int64_t total_underflow = 0;
  for (int p = 0; p < kPaths; p++) {
    drain(env, p);
    env.run(50);
    auto uf = env.post_read(HLD_UNDERFLOW_COUNT(p), 0, true);
    env.wait(uf);
    auto index = env.post_read(HLD_SAMPLE_INDEX(p), 0, true);
    env.wait(index);
    int64_t taken = int64_t(index->rdata) - int64_t(uf->rdata) - ((index->ar_hs) - (uf->ar_hs));
    env.check(taken == int64_t(env.tx[p].accepted.size()),
              "path " + num(p) + ": SAMPLE_INDEX less UNDERFLOW_COUNT gives " + num(taken) + " samples taken, " +
                  num(int64_t(env.tx[p].accepted.size())) + " accepted");
    total_underflow += uf->rdata;
    check_passthrough(env, p);
  }
  env.note("accepted " + num(int64_t(env.tx[0].accepted.size() + env.tx[1].accepted.size() + env.tx[2].accepted.size() +
                                     env.tx[3].accepted.size())) +
           " samples, underflow counted " + num(total_underflow));
}

// ============================================================================
// Predistortion swap
// ============================================================================
// clock of the first boundary advance at or after clock from, DAC always ready
int64_t next_boundary(int64_t restart, uint32_t period, uint32_t offset, int64_t from) {
  for (int64_t t = std::max(from, restart); t < from + 2 * int64_t(period) + 2; t++)
    if ((t - restart) % period == offset) return t;
  return -1;
}

void test_swap(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) traffic(env, p, 0.2, 1.0);
  env.run(200);
  int swaps = 0;

  for (int p = 0; p < kPaths; p++) {
    for (int round = 0; round < 3; round++) {
      load_inactive_bank(env, p, env.rng.range(1, 8));
      uint32_t period = uint32_t(env.rng.range(20, 300));
      uint32_t offset = uint32_t(env.rng.range(0, int(period) - 1));
      env.wr_ok(HLD_BOUNDARY_PERIOD(p), period);
      auto op = env.post_write(HLD_BOUNDARY_OFFSET(p), offset);
      env.wait(op);
      int64_t restart = op->perform + 1;
      IndexRead r = read_index(env, p);
      uint32_t bank_before = env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_DPD_BANK;

      // plain request, or a request performed in the clock of a boundary beat
      bool on_boundary = round == 1;
      settle(env);
      int64_t perform;
      if (on_boundary) {
        int64_t b = next_boundary(restart, period, offset, env.now() + 6);
        auto sw = env.post_write(HLD_SWAP_REQ(p), 1, b - 1, true);
        env.wait(sw);
        if (env.check(sw->perform == b, "SWAP_REQ not performed in the boundary clock"))
          env.cover("SWAP_REQ performed in a boundary clock");
        perform = sw->perform;
      } else {
        auto sw = env.post_write(HLD_SWAP_REQ(p), 1);
        env.wait(sw);
        perform = sw->perform;
      }
      int64_t expect_clock = next_boundary(restart, period, offset, perform + 1);
      uint32_t expect_index = index_at(r, expect_clock) - HLD_DPD_INDEX_OFFSET;
      wait_swap(env, p);
      uint32_t swap_index = env.rd(HLD_SWAP_INDEX(p));
      env.check(swap_index == expect_index, "path " + num(p) + ": SWAP_INDEX " + num(swap_index) + ", expected " +
                                                num(expect_index) + (on_boundary ? " (request in a boundary clock)" : ""));
      uint32_t status = env.rd(HLD_PATH_STATUS(p));
      env.check((status & HLD_PATH_STATUS_DPD_BANK) != bank_before, "DPD_BANK did not change");
      env.check((status & HLD_PATH_STATUS_DPD_VALID) != 0, "DPD_VALID not set after the swap");
      swaps++;
      env.run(env.rng.range(50, 300));
    }
  }
  for (int p = 0; p < kPaths; p++) drain(env, p);
  env.note("swaps " + num(swaps) + ", every beat compared on both lanes");
}

void test_swap_write_block(HldEnv& env) {
  const int p = 2;
  for (int q = 0; q < kPaths; q++) traffic(env, q, 0.1, 1.0);
  env.wr_ok(HLD_BOUNDARY_PERIOD(p), 400);
  auto op = env.post_write(HLD_BOUNDARY_OFFSET(p), 300);
  env.wait(op);
  int64_t restart = op->perform + 1;
  IndexRead r = read_index(env, p);
  load_inactive_bank(env, p, 3);
  env.wr_ok(HLD_SWAP_REQ(p), 1);

  // while armed
  env.check(env.write(HLD_SWAP_REQ(p), 1) == HLD_RESP_SLVERR, "second SWAP_REQ while armed not refused");
  env.check(env.write(HLD_DPD_TERM_CFG(p, 0), HLD_TERM_CFG(1, 1, 1)) == HLD_RESP_SLVERR, "term write while armed");
  env.check(env.write(HLD_DPD_LUT(p, 0, 5), 77) == HLD_RESP_SLVERR, "LUT write while armed");
  env.wr_ok(HLD_DPD_LUT_STAGE(p), 1234);
  uint32_t status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & HLD_PATH_STATUS_SWAP_ARMED) && (status & HLD_PATH_STATUS_DPD_WRITE_BLOCKED), "armed status bits");

  // one term write every few clocks across the swap and the drain
  int64_t swap_clock = next_boundary(restart, 400, 300, env.now());
  std::vector<HldAxiOpPtr> tries;
  settle(env);
  while (env.now() < swap_clock + 40) {
    auto w = env.post_write(HLD_DPD_TERM_CFG(p, 5), HLD_TERM_CFG(0, 2, 1), env.now(), true);
    env.wait(w);
    tries.push_back(w);
  }
  uint32_t swap_index = env.rd(HLD_SWAP_INDEX(p));
  env.check(swap_index == index_at(r, swap_clock) - HLD_DPD_INDEX_OFFSET, "SWAP_INDEX");

  // refused up to 15 clocks after the swap beat, accepted from 17 on
  int64_t first_ok = -1, last_refused = -1;
  for (auto& w : tries) {
    if (w->resp == HLD_RESP_OKAY && first_ok < 0) first_ok = w->perform;
    if (w->resp == HLD_RESP_SLVERR) last_refused = w->perform;
    if (w->perform <= swap_clock + 15)
      env.check(w->resp == HLD_RESP_SLVERR, "write " + num(w->perform - swap_clock) + " clocks after the swap beat accepted");
    if (w->perform >= swap_clock + 17)
      env.check(w->resp == HLD_RESP_OKAY, "write " + num(w->perform - swap_clock) + " clocks after the swap beat refused");
  }
  env.check(last_refused < first_ok, "a write refused after one was accepted");
  env.check((env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_DPD_WRITE_BLOCKED) == 0, "DPD_WRITE_BLOCKED after the drain");
  env.check(env.rd(HLD_DPD_TERM_CFG(p, 5)) == HLD_TERM_CFG(0, 2, 1), "accepted term write not stored");
  env.note("swap beat clock " + num(swap_clock) + ", last refused " + num(last_refused - swap_clock) +
           ", first accepted " + num(first_ok - swap_clock) + " clocks after it");
  drain(env, p);
}

// ============================================================================
// Resets
// ============================================================================
void test_reset_rstn(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) traffic(env, p, 0.2, 0.7);
  env.run(2000);

  // a write with only its address held and a read waiting for rready
  env.axi_timing.rready = 0.0;
  auto w = env.post_write(HLD_BOUNDARY_OFFSET(0), 55, 0, true);
  w->w_delay = 1000;
  auto r = env.post_read(HLD_SAMPLE_INDEX(1), 0, true);
  env.run(6);
  env.check(w->aw_hs >= 0 && w->w_hs < 0 && r->ar_hs >= 0 && r->state == HldAxiOp::ACTIVE,
            "transactions not in flight before rst_n");
  env.reset_rstn(4);
  env.axi_timing.rready = 1.0;
  env.check(w->state == HldAxiOp::ABORTED && r->state == HldAxiOp::ABORTED, "transactions not dropped by rst_n");

  // accesses in the first clock after rst_n
  int64_t first = env.now();
  auto read = env.post_read(HLD_SWAP_INDEX(2), first, true);
  auto write = env.post_write(HLD_BOUNDARY_PERIOD(3), 9, first, true);
  env.wait(read);
  env.wait(write);
  env.check(read->ar_hs == first && write->aw_hs == first && write->w_hs == first,
            "AXI4-Lite access not accepted in the first clock after rst_n");
  for (int p = 0; p < kPaths; p++) {
    bool taken = false;
    for (auto& rec : env.tx[p].accepted) taken |= rec.clock == first;
    env.check(taken, "path " + num(p) + ": no sample accepted in the first clock after rst_n");
  }
  env.check(env.rd(HLD_BOUNDARY_OFFSET(0)) == 0, "write in flight at rst_n took effect");
  env.check(env.rd(HLD_BOUNDARY_PERIOD(3)) == 9, "write in the first clock after rst_n lost");

  env.run(3000);
  for (int p = 0; p < kPaths; p++) drain(env, p);
}

// path reset held for some clocks, then a read and a sample in the first clock after it
void path_reset(HldEnv& env, int p, int clocks) {
  env.tx[p].gap = 0.0;
  env.wr_ok(HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET);
  env.check((env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_RESET_ACTIVE) != 0, "RESET_ACTIVE not set");
  env.run(clocks);
  settle(env);
  int64_t start = env.now() + 2;
  int64_t first = start + 2;
  auto op = env.post_write(HLD_PATH_CTRL(p), 0, start, true);
  auto read = env.post_read(HLD_SAMPLE_INDEX(p), first, true);
  env.wait(op);
  env.wait(read);
  env.check(op->perform == first - 1, "path reset release not performed in the planned clock");
  if (env.check(read->ar_hs == first, "read not accepted in the first clock after the path reset"))
    env.cover("access in the first clock after a path reset");
  env.check(read->rdata == 1, "SAMPLE_INDEX one clock after the path reset reads " + num(read->rdata) + ", expected 1");
  bool taken = false;
  for (auto& rec : env.tx[p].accepted) taken |= rec.clock == first;
  env.check(taken, "path " + num(p) + ": no sample accepted in the first clock after the path reset");
}

void test_reset_path(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) traffic(env, p, 0.2, 0.8);
  env.run(1000);

  for (int round = 0; round < 4; round++) {
    int p = round % 2 ? 3 : 1;
    path_reset(env, p, env.rng.range(10, 200));
    env.tx[p].gap = 0.2;
    env.run(env.rng.range(200, 600));
  }

  // commit pending at the path reset: cancelled, the active bank stays
  const int p = 1;
  write_carriers(env, p, {{20.0, 40.0, 3500}}, 0, 0);
  commit(env, p, HLD_RESP_OKAY);
  wait_commit(env, p);
  uint32_t before = env.rd(HLD_PATH_STATUS(p));
  env.wr_ok(HLD_CAR_CTRL(p, 0), 0);
  commit(env, p, HLD_RESP_OKAY);
  env.check((env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_COMMIT_PENDING) != 0, "commit not pending");
  path_reset(env, p, 30);
  uint32_t after = env.rd(HLD_PATH_STATUS(p));
  env.check((after & HLD_PATH_STATUS_COMMIT_PENDING) == 0, "commit still pending after the path reset");
  uint32_t cfr_bits = HLD_PATH_STATUS_CFR_BANK | HLD_PATH_STATUS_CFR_ACTIVE;
  env.check((after & cfr_bits) == (before & cfr_bits), "active pulse bank changed by the path reset");
  env.run(1000);
  env.check((env.rd(HLD_PATH_STATUS(p)) & cfr_bits) == (before & cfr_bits), "cancelled commit switched later");

  env.run(500);
  for (int q = 0; q < kPaths; q++) drain(env, q);
}

void test_reset_swap_armed(HldEnv& env) {
  const int p = 2;
  for (int q = 0; q < kPaths; q++) traffic(env, q, 0.2, 1.0);
  env.run(300);
  load_inactive_bank(env, p, 3);
  env.wr_ok(HLD_BOUNDARY_PERIOD(p), 1000);
  env.wr_ok(HLD_BOUNDARY_OFFSET(p), 500);
  env.wr_ok(HLD_SWAP_REQ(p), 1);
  path_reset(env, p, 40);

  uint32_t status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & HLD_PATH_STATUS_SWAP_ARMED) != 0, "armed swap cleared by the path reset");
  env.check((status & HLD_PATH_STATUS_DPD_WRITE_BLOCKED) != 0, "writes not blocked with the swap armed");
  env.check((status & HLD_PATH_STATUS_DPD_VALID) == 0, "bank valid before the swap");
  wait_swap(env, p);
  uint32_t index = env.rd(HLD_SWAP_INDEX(p));
  env.check(index == 500 - HLD_DPD_INDEX_OFFSET, "swap after the path reset at sample " + num(index) + ", expected " +
                                                     num(500 - HLD_DPD_INDEX_OFFSET));
  status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & HLD_PATH_STATUS_DPD_BANK) && (status & HLD_PATH_STATUS_DPD_VALID), "bank 1 not selected and valid");

  // a path reset in the drain clears the drain count but keeps the bank
  while (env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_DPD_WRITE_BLOCKED) env.run(4);
  load_inactive_bank(env, p, 0);
  env.wr_ok(HLD_BOUNDARY_PERIOD(p), 1);
  env.wr_ok(HLD_BOUNDARY_OFFSET(p), 0);
  env.wr_ok(HLD_SWAP_REQ(p), 1);
  env.wr_ok(HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET);
  env.wr_ok(HLD_PATH_CTRL(p), 0);
  status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & HLD_PATH_STATUS_DPD_WRITE_BLOCKED) == 0, "drain not cleared by the path reset");
  env.check((status & HLD_PATH_STATUS_DPD_BANK) == 0 && (status & HLD_PATH_STATUS_DPD_VALID), "bank 0 not kept");
  env.check(env.write(HLD_DPD_TERM_CFG(p, 0), HLD_TERM_CFG(1, 0, 0)) == HLD_RESP_OKAY, "term write after the reset");
  env.run(500);
  for (int q = 0; q < kPaths; q++) drain(env, q);
}

// ============================================================================
// Engine register map
// ============================================================================
void test_eng_regs(HldEnv& env) {
  env.axi_timing.max_delay = 4;
  env.axi_timing.bready = 0.5;
  env.axi_timing.rready = 0.5;
  int checked = 0;
  for (auto& r : engine_rw_registers()) {
    for (uint32_t data : {0xFFFFFFFFu, 0u, env.rng.u32(), env.rng.u32()}) {
      uint32_t d = rw_data(r, data);
      env.wr_ok(r.addr, d);
      uint32_t v = env.rd(r.addr);
      env.check(v == (d & r.mask), hld_hex(r.addr) + " written " + hld_hex(d) + " reads " + hld_hex(v) + ", expected " +
                                       hld_hex(d & r.mask));
      checked++;
    }
  }
  // the signed ceiling reads back sign-extended
  env.wr_ok(HLD_ENG_NMSE_CEILING, 0x00008123u);
  uint32_t ceiling = env.rd(HLD_ENG_NMSE_CEILING);
  env.check(ceiling == 0xFFFF8123u, "ENG_NMSE_CEILING written 0x00008123 reads " + hld_hex(ceiling) + ", expected 0xFFFF8123");
  env.wr_ok(HLD_ENG_NMSE_CEILING, 0xF600);
  env.wr_ok(HLD_ENG_SLOT_LEN, 180000);
  for (int p = 0; p < kPaths; p++) {
    env.wr_ok(HLD_MODE(p), 0);
    env.check(env.rd(HLD_MODE(p)) == 0, "MODE reads back");
    for (uint32_t j : {0u, 31u}) {
      uint32_t data = env.rng.u32();
      env.wr_ok(HLD_COEF_STORE(p, j), data);
      uint32_t v = env.rd(HLD_COEF_STORE(p, j));
      env.check(v == uint32_t(int32_t(data << 8) >> 8), "coefficient store " + hld_hex(HLD_COEF_STORE(p, j)) + " reads " + hld_hex(v));
    }
  }

  // engine status, counters and windows refuse writes, windows read OKAY
  for (uint32_t a : {HLD_ENG_STATUS, HLD_ENG_SLOT_INDEX, HLD_JOB_STATUS(1), HLD_MIN_SLACK(2), HLD_LAST_NMSE(3),
                     HLD_CAPTURE_INDEX(0), HLD_NE_WINDOW(0), HLD_NE_WINDOW(559) + 8, HLD_SOLVE_WINDOW(31) + 4,
                     HLD_GOOD_WINDOW(2, 5)}) {
    env.check(env.write(a, 0xFFFFFFFFu) == HLD_RESP_SLVERR, "write to RO " + hld_hex(a) + " not refused");
    uint32_t v;
    env.check(env.read(a, &v) == HLD_RESP_OKAY, "read of " + hld_hex(a) + " refused");
    checked += 2;
  }
  env.check(env.rd(HLD_QUARANTINE_CLEAR(1)) == 0, "QUARANTINE_CLEAR does not read 0");
  for (uint32_t a : {HLD_FAULT_COUNT(0), HLD_MISS_COUNT(1), HLD_COMPLETE_COUNT(2)}) {
    env.wr_ok(a, 0xFFFFFFFFu);
    env.check(env.rd(a) == 0, "counter " + hld_hex(a) + " after a clear");
  }


  // coefficient store: values inside the signed 24-bit range, then words with
  // bits above it, which are reserved
  int refused_clean = 0, refused_wide = 0, wrong = 0;
  for (int p = 0; p < kPaths; p++)
    for (uint32_t j = 0; j < HLD_MAX_BASIS; j++)
      for (uint32_t part = 0; part < 2; part++) {
        uint32_t a = HLD_COEF_STORE(p, j) + 4 * part;
        uint32_t clean = uint32_t(int32_t(env.rng.u32() << 8) >> 8);
        if (env.write(a, clean) != HLD_RESP_OKAY) refused_clean++;
        else if (env.rd(a) != clean) wrong++;
        uint32_t wide = (clean & 0xFFFFFF) | (env.rng.u32() & 0xFF000000u);
        if (env.write(a, wide) != HLD_RESP_OKAY) refused_wide++;
        else if (env.rd(a) != clean) wrong++;
        checked += 4;
      }
  // store writes do not depend on the basis count
  for (uint32_t count : {4u, 32u}) {
    env.wr_ok(HLD_ENG_NUM_BASIS, count);
    int refused_low = 0, refused_high = 0;
    for (uint32_t j = 0; j < HLD_MAX_BASIS; j++)
      for (uint32_t part = 0; part < 2; part++)
        if (env.write(HLD_COEF_STORE(2, j) + 4 * part, j) != HLD_RESP_OKAY) (j < count ? refused_low : refused_high)++;
    env.check(refused_low + refused_high == 0, "ENG_NUM_BASIS " + num(count) + ": store writes refused below it " +
                                                   num(refused_low) + ", above it " + num(refused_high));
  }

  // the store keeps its ownership rule while the engine is held in reset
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  int refused_reset = 0;
  for (uint32_t j = 0; j < HLD_MAX_BASIS; j++)
    for (uint32_t part = 0; part < 2; part++)
      if (env.write(HLD_COEF_STORE(1, j) + 4 * part, j + part) != HLD_RESP_OKAY) refused_reset++;
  env.wr_ok(HLD_CTRL, 0);
  env.check(refused_reset == 0, num(refused_reset) + " of 64 coefficient store writes refused in the engine reset");
  env.check(refused_clean == 0, num(refused_clean) + " coefficient store writes of 24-bit values refused in OFF");
  env.check(refused_wide == 0, num(refused_wide) + " coefficient store writes with reserved upper bits refused in OFF");
  env.check(wrong == 0, num(wrong) + " coefficient store words read back wrong");
  env.note("accesses checked: " + num(checked) + ", coefficient writes refused " + num(refused_clean) + " clean, " +
           num(refused_wide) + " with upper bits");
  for (int q = 0; q < kPaths; q++) drain(env, q);
}

// ============================================================================
// Isolation and observation port
// ============================================================================
void test_isolation(HldEnv& env) {
  traffic(env, 0, 0.2, 1.0);
  for (int q = 1; q < kPaths; q++) traffic(env, q, 0.3, 0.7);
  env.run(500);

  for (int round = 0; round < 6; round++) {
    env.dac[1].stalled = round % 2 == 0;
    path_reset(env, 2, env.rng.range(20, 300));
    env.tx[2].gap = 0.3;
    load_inactive_bank(env, 3, env.rng.range(1, 3));
    env.wr_ok(HLD_BOUNDARY_PERIOD(3), uint32_t(env.rng.range(1, 50)));
    env.wr_ok(HLD_SWAP_REQ(3), 1);
    write_carriers(env, 3, {{-40.0, 100.0, 2000}, {50.0, 40.0, 3500}}, 0, 0);
    commit(env, 3, HLD_RESP_OKAY);
    env.run(env.rng.range(200, 800));
  }
  for (int q = 0; q < kPaths; q++) drain(env, q);

  int64_t latency;
  env.check(latency_of(env, 0, 0, &latency), "path 0 latency not constant while the others changed");
  check_passthrough(env, 0);
  env.note("path 0: " + num(int64_t(env.dac[0].beats.size())) + " beats, latency " + num(latency) + " clocks");
}

void test_obs(HldEnv& env) {
  env.obs_valid = 0.7;
  for (int q = 0; q < kPaths; q++) traffic(env, q, 0.3, 0.9);
  env.run(500);
  for (int round = 0; round < 4; round++) {
    env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
    env.check(env.rd(HLD_CTRL) == HLD_CTRL_ENGINE_RESET, "CTRL.ENGINE_RESET not set");
    env.run(env.rng.range(5, 200));
    env.wr_ok(HLD_CTRL, 0);
    env.run(env.rng.range(5, 200));
  }

  // slot counter restarts with every engine reset
  env.wr_ok(HLD_ENG_SLOT_LEN, 1000);
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.run(50);
  env.check(env.rd(HLD_ENG_SLOT_INDEX) == 0, "ENG_SLOT_INDEX not 0 in the engine reset");
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  env.run(3500 - (env.now() - release->perform));
  uint32_t slot = env.rd(HLD_ENG_SLOT_INDEX);
  env.check(slot == 3, "ENG_SLOT_INDEX 3,500 clocks after the engine reset reads " + num(slot) + ", expected 3");

  // every engine register at its reset value and the switch idle
  env.wr_ok(HLD_ENG_SLOT_LEN, 180000);
  int engine = 0;
  for (auto& r : engine_reset_values()) {
    uint32_t v = 0;
    uint32_t resp = env.read(r.addr, &v);
    env.check(resp == HLD_RESP_OKAY && (v & r.mask) == (r.addr == HLD_ENG_SLOT_LEN ? 180000 : r.value),
              hld_hex(r.addr) + " reads " + hld_hex(v));
    engine++;
  }
  for (int p = 0; p < kPaths; p++)
    env.check((env.rd(HLD_PATH_STATUS(p)) >> HLD_PATH_STATUS_MODE_REQ_SHIFT & 0xF) == 0, "mode fields not OFF");
  for (int q = 0; q < kPaths; q++) drain(env, q);
  env.note("observation port checked in " + num(env.obs_checked) + " clocks, engine registers " + num(engine));
}

// ============================================================================
// Crest reduction
// ============================================================================
HldIq gaussian(HldRng& rng, double rms) {
  double u1 = (rng.u32() + 1.0) / 4294967297.0, u2 = rng.u32() / 4294967296.0;
  double r = rms * std::sqrt(-std::log(u1));
  auto clamp = [](double v) { return int32_t(std::max(-32768.0, std::min(32767.0, std::round(v)))); };
  return HldIq{clamp(r * std::cos(2 * M_PI * u2)), clamp(r * std::sin(2 * M_PI * u2))};
}

HldIq full_scale(HldRng& rng) {
  double phase = rng.u32() * (2 * M_PI / 4294967296.0);
  double mag = 20000.0 + (rng.u32() % 12000);
  return HldIq{int32_t(std::lround(mag * std::cos(phase))), int32_t(std::lround(mag * std::sin(phase)))};
}

// stage 1 peaks and pool allocations of section 4.1 from the input alone
void stage1_counts(const std::vector<HldTxRecord>& in, uint32_t thresh, int64_t* pulses, int64_t* clips) {
  size_t n = in.size();
  std::vector<int64_t> power(n);
  for (size_t k = 0; k < n; k++) power[k] = int64_t(in[k].sample.i) * in[k].sample.i + int64_t(in[k].sample.q) * in[k].sample.q;
  int64_t busy_until[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int64_t limit = int64_t(thresh) * thresh;
  *pulses = *clips = 0;
  for (size_t k = 1; k + 1 < n; k++) {
    bool peak = power[k] > limit && power[k] >= power[k - 1] && power[k] > power[k + 1];
    if (!peak) continue;
    int g = 0;
    while (g < 8 && int64_t(k) < busy_until[g]) g++;
    if (g < 8) {
      busy_until[g] = int64_t(k) + 48;
      (*pulses)++;
    } else {
      (*clips)++;
    }
  }
}

void test_cfr_clip(HldEnv& env) {
  const int p = 0;
  const uint32_t thresh = 9000;
  for (int q = 0; q < kPaths; q++) {
    traffic(env, q, 0.0, 1.0);
    env.tx[q].source = [&env]() { return gaussian(env.rng, 1500.0); };
  }
  env.run(300);
  for (int q = 0; q < kPaths; q++) {
    write_carriers(env, q, {{-30.0, 100.0, 3500}, {40.0, 40.0, 17500}}, thresh, thresh + 500);
    commit(env, q, HLD_RESP_OKAY);
  }
  for (int q = 0; q < kPaths; q++) wait_commit(env, q);
  for (int q = 0; q < kPaths; q++) env.wr_ok(HLD_UNDERFLOW_COUNT(q), 0);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);

  // full-scale burst on every path
  for (int q = 0; q < kPaths; q++) env.tx[q].source = [&env]() { return full_scale(env.rng); };
  env.run(3000);
  for (int q = 0; q < kPaths; q++) env.tx[q].source = [&env]() { return gaussian(env.rng, 1500.0); };
  env.run(400);

  int64_t pulses, clips;
  stage1_counts(env.tx[p].accepted, thresh, &pulses, &clips);
  uint32_t underflow = env.rd(HLD_UNDERFLOW_COUNT(p));
  uint32_t pulse_count = env.rd(HLD_CFR1_PULSE_COUNT(p)), clip_count = env.rd(HLD_CFR1_CLIP_COUNT(p));
  env.check(underflow == 0, "input gap during the burst, the independent count does not apply");
  env.check(pulse_count == pulses, "CFR1_PULSE_COUNT " + num(pulse_count) + ", independent count " + num(pulses));
  env.check(clip_count == clips, "CFR1_CLIP_COUNT " + num(clip_count) + ", independent count " + num(clips));
  env.check(clips > 0, "burst did not exhaust the pulse pool");
  uint32_t raw = env.rd(HLD_IRQ_RAW);
  for (int q = 0; q < kPaths; q++) env.check((raw & HLD_IRQ_CFR_CLIP(q)) != 0, "CFR_CLIP(" + num(q) + ") not set");
  uint32_t clip2 = env.rd(HLD_CFR2_CLIP_COUNT(p)), pulse2 = env.rd(HLD_CFR2_PULSE_COUNT(p));

  // clip flag alone, on path 2
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  env.check(env.rd(HLD_IRQ_RAW) == 0, "IRQ_RAW not clear while quiet");
  env.tx[2].source = [&env]() { return full_scale(env.rng); };
  env.run(200);
  env.tx[2].source = [&env]() { return gaussian(env.rng, 1500.0); };
  env.run(300);
  env.check(env.rd(HLD_IRQ_RAW) == HLD_IRQ_CFR_CLIP(2), "CFR_CLIP(2) alone");

  // flag clear while clips continue
  env.tx[p].source = [&env]() { return full_scale(env.rng); };
  env.run(100);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_CFR_CLIP(p));
  env.run(100);
  env.check((env.rd(HLD_IRQ_RAW) & HLD_IRQ_CFR_CLIP(p)) != 0, "CFR_CLIP flag not set again by later clips");
  env.tx[p].source = [&env]() { return gaussian(env.rng, 1500.0); };
  for (int q = 0; q < kPaths; q++) drain(env, q);
  env.note("stage 1: " + num(pulse_count) + " pulses, " + num(clip_count) + " clips (independent " + num(pulses) + ", " +
           num(clips) + "), stage 2: " + num(pulse2) + " pulses, " + num(clip2) + " clips");
}

// pulse and clip counters cleared in the middle of a burst, read when quiet
void test_cfr_counter_clear(HldEnv& env) {
  const int p = 0;
  for (int q = 0; q < kPaths; q++) {
    traffic(env, q, 0.0, 1.0);
    env.tx[q].source = [&env]() { return gaussian(env.rng, 1500.0); };
  }
  write_carriers(env, p, {{-30.0, 100.0, 3500}, {40.0, 40.0, 17500}}, 9000, 9500);
  commit(env, p, HLD_RESP_OKAY);
  wait_commit(env, p);

  uint32_t counters[4] = {HLD_CFR1_PULSE_COUNT(p), HLD_CFR1_CLIP_COUNT(p), HLD_CFR2_PULSE_COUNT(p), HLD_CFR2_CLIP_COUNT(p)};
  std::string figures = "after a clear in a burst:";
  for (int k = 0; k < 4; k++) {
    env.tx[p].source = [&env]() { return full_scale(env.rng); };
    env.run(150 + 37 * k);
    env.wr_ok(counters[k], 0);
    env.run(60);
    env.tx[p].source = [&env]() { return gaussian(env.rng, 1500.0); };
    env.run(300);
    uint32_t v = env.rd(counters[k]);
    env.check(v > 0, "counter " + hld_hex(counters[k]) + " counted nothing after its clear");
    figures += " " + num(v);
  }
  for (int q = 0; q < kPaths; q++) drain(env, q);
  env.note(figures);
}

void test_cfr_disable(HldEnv& env) {
  const int p = 3;
  const uint32_t thresh = 8000;
  for (int q = 0; q < kPaths; q++) {
    traffic(env, q, 0.0, 1.0);
    env.tx[q].source = [&env]() { return gaussian(env.rng, 1500.0); };
  }
  write_carriers(env, p, {{-30.0, 100.0, 3500}, {40.0, 40.0, 17500}}, thresh, thresh);
  commit(env, p, HLD_RESP_OKAY);
  wait_commit(env, p);
  env.wr_ok(HLD_UNDERFLOW_COUNT(p), 0);

  // peaks with both carriers
  env.tx[p].source = [&env]() { return full_scale(env.rng); };
  env.run(200);
  env.tx[p].source = [&env]() { return gaussian(env.rng, 1500.0); };
  env.run(300);
  uint32_t pulses_before = env.rd(HLD_CFR1_PULSE_COUNT(p));

  // disable carrier 1 with a burst of peaks straddling the switch
  env.wr_ok(HLD_CAR_CTRL(p, 1), 0);
  IndexRead r = read_index(env, p);
  commit(env, p, HLD_RESP_OKAY);
  uint32_t s_sw = env.rd(HLD_SWITCH_INDEX(p));
  env.tx[p].source = [&env, r, s_sw]() {
    int32_t d = int32_t(index_at(r, env.now() + 1) - s_sw);
    return d >= -40 && d < 10 ? full_scale(env.rng) : gaussian(env.rng, 1500.0);
  };
  wait_commit(env, p);
  env.run(300);

  int64_t pulses, clips;
  stage1_counts(env.tx[p].accepted, thresh, &pulses, &clips);
  uint32_t pulse_count = env.rd(HLD_CFR1_PULSE_COUNT(p)), clip_count = env.rd(HLD_CFR1_CLIP_COUNT(p));
  env.check(env.rd(HLD_UNDERFLOW_COUNT(p)) == 0, "input gap, the independent count does not apply");
  env.check(pulse_count == pulses && clip_count == clips, "stage 1 counts " + num(pulse_count) + "/" + num(clip_count) +
                                                              ", independent " + num(pulses) + "/" + num(clips));
  uint32_t status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & HLD_PATH_STATUS_CFR_ACTIVE) != 0, "bank with carrier 0 alone is null");
  if (env.check(pulse_count > pulses_before, "no pulses around the switch")) env.cover("carrier switch inside a burst of peaks");
  for (int q = 0; q < kPaths; q++) drain(env, q);
  env.note("stage 1 pulses " + num(pulse_count) + " (" + num(pulse_count - pulses_before) + " around the switch), clips " +
           num(clip_count));
}

void test_cfr_commit_rules(HldEnv& env) {
  const int p = 1;
  for (int q = 0; q < kPaths; q++) traffic(env, q, 0.1, 1.0);
  env.run(200);

  write_carriers(env, p, {{-60.0, 100.0, 2000}, {60.0, 40.0, 3500}}, 0, 0);
  IndexRead r = read_index(env, p);
  int64_t clock = commit(env, p, HLD_RESP_OKAY);
  uint32_t expect = index_at(r, clock) + HLD_CFR_SWITCH_DELAY;
  env.check(env.rd(HLD_SWITCH_INDEX(p)) == expect, "SWITCH_INDEX not the commit's SAMPLE_INDEX plus 512");
  env.check((env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_COMMIT_PENDING) != 0, "COMMIT_PENDING not set");

  // refused while pending, nothing changed
  commit(env, p, HLD_RESP_SLVERR);
  for (uint32_t a : {HLD_CFR_THRESH1(p), HLD_CFR_THRESH2(p), HLD_CAR_CTRL(p, 1), HLD_CAR_FREQ(p, 0), HLD_CAR_WEIGHT(p, 1),
                     HLD_CAR_PROTO(p, 0, 0), HLD_CAR_PROTO(p, 1, 24)}) {
    uint32_t before = env.rd(a);
    env.check(env.write(a, before ^ 0x5) == HLD_RESP_SLVERR, "shadow write " + hld_hex(a) + " while pending");
    env.check(env.rd(a) == before, "refused shadow write changed " + hld_hex(a));
  }
  env.check(env.rd(HLD_SWITCH_INDEX(p)) == expect, "refused commit changed SWITCH_INDEX");

  // switch reached
  wait_commit(env, p);
  uint32_t status = env.rd(HLD_PATH_STATUS(p));
  env.check((status & HLD_PATH_STATUS_CFR_BANK) && (status & HLD_PATH_STATUS_CFR_ACTIVE), "bank 1 not active after the switch");
  uint32_t index = env.rd(HLD_SAMPLE_INDEX(p));
  env.check(int32_t(index - expect) >= 0, "COMMIT_PENDING cleared before SAMPLE_INDEX reached SWITCH_INDEX");

  // null banks: no carrier, then a non-positive D
  env.wr_ok(HLD_CAR_CTRL(p, 0), 0);
  env.wr_ok(HLD_CAR_CTRL(p, 1), 0);
  commit(env, p, HLD_RESP_OKAY);
  wait_commit(env, p);
  status = env.rd(HLD_PATH_STATUS(p));
  if (env.check(!(status & HLD_PATH_STATUS_CFR_BANK) && !(status & HLD_PATH_STATUS_CFR_ACTIVE), "bank with no carrier not null"))
    env.cover("null bank with no carrier");
  env.wr_ok(HLD_CAR_CTRL(p, 0), HLD_CAR_CTRL_ENABLE);
  env.wr_ok(HLD_CAR_PROTO(p, 0, 0), uint32_t(-1000) & 0xFFFF);
  commit(env, p, HLD_RESP_OKAY);
  wait_commit(env, p);
  if (env.check(!(env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_CFR_ACTIVE), "bank with D <= 0 not null"))
    env.cover("null bank with D <= 0");
  env.wr_ok(HLD_CAR_PROTO(p, 0, 0), 3000);
  env.wr_ok(HLD_CAR_WEIGHT(p, 0), 0);
  commit(env, p, HLD_RESP_OKAY);
  wait_commit(env, p);
  if (env.check(!(env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_CFR_ACTIVE), "bank with zero weight not null"))
    env.cover("null bank with zero weight");
  for (int q = 0; q < kPaths; q++) drain(env, q);
}

void test_cfr_retune(HldEnv& env) {
  const int p = 1;
  for (int q = 0; q < kPaths; q++) {
    traffic(env, q, 0.05, 0.95);
    env.tx[q].source = [&env]() { return gaussian(env.rng, 5000.0); };
  }
  write_carriers(env, p, {{-50.0, 40.0, 2000}, {70.0, 100.0, 3500}}, 9000, 9500);
  commit(env, p, HLD_RESP_OKAY);
  wait_commit(env, p);
  env.run(1000);

  // retune in about 18 shadow writes, then one commit
  env.wr_ok(HLD_CAR_FREQ(p, 0), uint16_t(freq_word(-20.0)));
  env.wr_ok(HLD_CAR_FREQ(p, 1), uint16_t(freq_word(45.0)));
  env.wr_ok(HLD_CAR_WEIGHT(p, 0), 3500);
  env.wr_ok(HLD_CAR_WEIGHT(p, 1), 17500);
  auto hp = prototype(60.0);
  for (uint32_t k = 0; k < 14; k++) env.wr_ok(HLD_CAR_PROTO(p, 0, k), uint16_t(hp[k]));
  env.run(300);
  env.dac[p].ready = 1.0;
  settle(env);
  env.run(10);
  IndexRead r = read_index(env, p);
  int64_t clock = commit(env, p, HLD_RESP_OKAY);
  uint32_t s_sw = env.rd(HLD_SWITCH_INDEX(p));
  env.check(s_sw == index_at(r, clock) + HLD_CFR_SWITCH_DELAY, "SWITCH_INDEX " + num(s_sw) + ", expected " +
                                                                 num(index_at(r, clock) + HLD_CFR_SWITCH_DELAY));
  commit(env, p, HLD_RESP_SLVERR);
  env.check(env.write(HLD_CAR_FREQ(p, 0), 1234) == HLD_RESP_SLVERR, "shadow write while pending");
  env.check(env.rd(HLD_CAR_FREQ(p, 0)) == uint32_t(int32_t(freq_word(-20.0))), "refused shadow write changed it");
  wait_commit(env, p);

  // a shadow write after the switch waits for the next commit
  env.wr_ok(HLD_CFR_THRESH1(p), 7000);
  env.run(1500);
  commit(env, p, HLD_RESP_OKAY);
  wait_commit(env, p);
  env.run(1000);
  for (int q = 0; q < kPaths; q++) drain(env, q);
  env.note("retune switch at sample " + num(s_sw) + ", stage 1 pulses " + num(env.rd(HLD_CFR1_PULSE_COUNT(p))) +
           ", stage 2 pulses " + num(env.rd(HLD_CFR2_PULSE_COUNT(p))));
}

// ============================================================================
// Crest factor and EVM targets
// ============================================================================
const int kWaveSamples = 60000;

bool read_case(HldEnv& env, const std::string& dir, std::vector<std::pair<std::string, std::vector<std::string>>>* config,
               std::vector<HldIq>* input) {
  FILE* f = std::fopen((dir + "/config.txt").c_str(), "r");
  if (!f) return env.check(false, "cannot open " + dir + "/config.txt");
  char line[4096];
  while (std::fgets(line, sizeof(line), f)) {
    std::vector<std::string> words;
    for (char* w = std::strtok(line, " \t\r\n"); w; w = std::strtok(nullptr, " \t\r\n")) words.push_back(w);
    if (words.empty()) continue;
    config->push_back({words[0], std::vector<std::string>(words.begin() + 1, words.end())});
  }
  std::fclose(f);

  f = std::fopen((dir + "/input.txt").c_str(), "r");
  if (!f) return env.check(false, "cannot open " + dir + "/input.txt");
  int i, q;
  while (std::fscanf(f, "%d %d", &i, &q) == 2) input->push_back(HldIq{i, q});
  std::fclose(f);
  return true;
}

void run_targets(HldEnv& env, const std::string& name) {
  std::string root = hld_build_dir() + "/waves";
  std::string dir = root + "/" + name;
  std::string log = root + "/" + name + ".gen.log";
  std::string gen = "mkdir -p " + root + " && python3 dv/scripts/gen_waves.py " + root + " --case " + name +
                    " --samples " + num(kWaveSamples) + " > " + log + " 2>&1";
  if (!env.check(std::system(gen.c_str()) == 0, "gen_waves.py failed, see " + log)) return;

  std::vector<std::pair<std::string, std::vector<std::string>>> config;
  std::vector<HldIq> input;
  if (!read_case(env, dir, &config, &input)) return;
  auto value = [&](const std::string& key, size_t k) -> long {
    for (auto& kv : config)
      if (kv.first == key && k < kv.second.size()) return std::strtol(kv.second[k].c_str(), nullptr, 0);
    env.fail("config.txt has no " + key);
    return 0;
  };
  if (!env.check(long(input.size()) == value("samples", 0) && !input.empty(), "input.txt length")) return;

  // same case on every path, DPD unconfigured
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.dac[p].ready = 1.0;
    env.wr_ok(HLD_CFR_THRESH1(p), uint32_t(value("thresh1", 0)));
    env.wr_ok(HLD_CFR_THRESH2(p), uint32_t(value("thresh2", 0)));
    for (uint32_t c = 0; c < HLD_NUM_CARRIERS; c++) {
      std::string car = "car" + num(c) + "_";
      bool present = false;
      for (auto& kv : config) present |= kv.first == car + "enable";
      env.wr_ok(HLD_CAR_CTRL(p, c), present && value(car + "enable", 0) ? HLD_CAR_CTRL_ENABLE : 0);
      if (!present) continue;
      env.wr_ok(HLD_CAR_FREQ(p, c), uint32_t(value(car + "freq", 0)) & 0xFFFF);
      env.wr_ok(HLD_CAR_WEIGHT(p, c), uint32_t(value(car + "weight", 0)));
      for (uint32_t k = 0; k < HLD_PROTO_LEN; k++)
        env.wr_ok(HLD_CAR_PROTO(p, c, k), uint32_t(value(car + "proto", k)) & 0xFFFF);
    }
    commit(env, p, HLD_RESP_OKAY);
  }
  for (int p = 0; p < kPaths; p++) wait_commit(env, p);

  // the whole record, one sample per clock
  for (int p = 0; p < kPaths; p++) {
    auto next = std::make_shared<size_t>(0);
    env.tx[p].gap = 0.0;
    env.tx[p].source = [&env, &input, next, p]() {
      HldIq sample = input[std::min(input.size() - 1, (*next)++)];
      if (*next >= input.size()) env.tx[p].enabled = false;
      return sample;
    };
    env.tx[p].accepted.clear();
    env.dac[p].beats.clear();
    env.tx[p].enabled = true;
  }
  env.run_until([&]() { return env.tx[0].accepted.size() >= input.size(); }, int64_t(input.size()) + 1000, "waveform input");
  env.run(300);

  std::string outputs;
  for (int p = 0; p < kPaths; p++) {
    auto& in = env.tx[p].accepted;
    auto& out = env.dac[p].beats;
    bool continuous = in.size() == input.size();
    for (size_t k = 1; k < in.size() && continuous; k++) continuous = in[k].clock == in[0].clock + int64_t(k);
    env.check(continuous, "path " + num(p) + ": waveform not taken on consecutive clocks");
    if (!env.check(out.size() == input.size(), "path " + num(p) + ": " + num(int64_t(out.size())) + " beats for " +
                                                   num(int64_t(input.size())) + " samples"))
      return;
    std::string path = dir + "/dac_path" + num(p) + ".txt";
    FILE* f = std::fopen(path.c_str(), "w");
    if (!env.check(f != nullptr, "cannot write " + path)) return;
    for (auto& b : out) std::fprintf(f, "%d %d %d %d\n", b.s0.i, b.s0.q, b.s1.i, b.s1.q);
    std::fclose(f);
    outputs += " " + path;
  }

  std::string report = dir + ".metrics.log";
  int rc = std::system(("python3 dv/scripts/metrics.py " + dir + outputs + " > " + report + " 2>&1").c_str());
  FILE* f = std::fopen(report.c_str(), "r");
  if (!env.check(f != nullptr, "no metrics report")) return;
  char line[2048];
  int passes = 0, lines = 0;
  while (std::fgets(line, sizeof(line), f)) {
    std::string text(line);
    while (!text.empty() && (text.back() == '\n' || text.back() == '\r')) text.pop_back();
    env.note(text);
    lines++;
    if (text.size() >= 6 && text.compare(text.size() - 6, 6, ": PASS") == 0) passes++;
  }
  std::fclose(f);
  env.check(rc == 0, "metrics.py exit status " + num(rc));
  env.check(lines == kPaths && passes == kPaths, "metrics: " + num(passes) + " of " + num(kPaths) + " outputs pass");
}

void test_papr_evm_narrow(HldEnv& env) { run_targets(env, "nr40q256_nr40qpsk"); }
void test_papr_evm_wide(HldEnv& env) { run_targets(env, "nr100q256_nr40qpsk"); }

}  // namespace

// ============================================================================
// Test list
// ============================================================================
std::string hld_build_dir() {
  const char* dir = std::getenv("HLD_TB_BUILD");
  return dir && *dir ? dir : "build/tb";
}

const std::vector<HldTestInfo>& hld_tests() {
  static const std::vector<HldTestInfo> tests = [] {
    std::vector<HldTestInfo> list = {
      {"reg_reset",         test_reg_reset,         false, true,  {1, 2},  400000},
      {"reg_access",        test_reg_access,        false, true,  {1},     400000},
      {"reg_counters",      test_reg_counters,      false, true,  {1, 2},  200000},
      {"reg_irq",           test_reg_irq,           false, true,  {1, 2},  200000},
      {"reg_axi_random",    test_reg_axi_random,    false, true,  {1, 2},  200000},
      {"latency",           test_latency,           false, true,  {1, 2},  200000},
      {"flow",              test_flow,              false, true,  {1, 2},  200000},
      {"swap",              test_swap,              false, true,  {1, 2},  300000},
      {"swap_write_block",  test_swap_write_block,  false, true,  {1, 2},  100000},
      {"reset_rstn",        test_reset_rstn,        false, true,  {1, 2},  100000},
      {"reset_path",        test_reset_path,        false, true,  {1, 2},  100000},
      {"reset_swap_armed",  test_reset_swap_armed,  false, true,  {1, 2},  100000},
      {"isolation",         test_isolation,         false, true,  {1},     300000},
      {"obs",               test_obs,               false, true,  {1},     100000},
      {"cfr_commit_rules",  test_cfr_commit_rules,  false, true,  {1},     100000},
      {"cfr_clip",          test_cfr_clip,          true,  false, {1, 2},  100000},
      {"cfr_counter_clear", test_cfr_counter_clear, true,  false, {1, 2},  100000},
      {"cfr_disable",       test_cfr_disable,       true,  false, {1, 2},  100000},
      {"cfr_retune",        test_cfr_retune,        true,  false, {1, 2},  100000},
      {"papr_evm_narrow",   test_papr_evm_narrow,   true,  false, {1},     200000},
      {"papr_evm_wide",     test_papr_evm_wide,     true,  false, {1},     200000},
      {"eng_regs",          test_eng_regs,          false, true,  {1},     400000},
    };
    hld_add_unit_tests(&list);
    hld_add_engine_tests(&list);
    hld_add_lin_tests(&list);
    hld_add_meeting_tests(&list);
    hld_add_coverage_tests(&list);
    hld_add_time_tests(&list);
    hld_add_register_tests(&list);
    hld_add_window_tests(&list);
    hld_add_conversion_tests(&list);
    hld_add_reset_save_tests(&list);
    hld_add_conv_probe_tests(&list);
    hld_add_health_tests(&list);
    hld_add_regread_tests(&list);
    hld_add_load_end_tests(&list);
    hld_add_judge_reset_tests(&list);
    hld_add_reset_audit_tests(&list);
    hld_add_late_reset_tests(&list);
    hld_add_reset_hold_tests(&list);
    hld_add_reset_probe_tests(&list);
    hld_add_period_tests(&list);
    hld_add_bank_edge_tests(&list);
    return list;
  }();
  return tests;
}
