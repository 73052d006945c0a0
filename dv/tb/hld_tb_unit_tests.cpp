// ============================================================================
// hld_tb_unit_tests.cpp : interpolator, interrupt and boundary tests
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;

std::string num(int64_t v) { return std::to_string(v); }

void settle(HldEnv& env) { env.run_until([&]() { return env.axi_idle(); }, 20000, "AXI4-Lite queue"); }

void traffic(HldEnv& env, int p, double gap) {
  env.tx[p].enabled = true;
  env.tx[p].gap = gap;
  env.dac[p].ready = 1.0;
  env.dac[p].stalled = false;
}

void drain(HldEnv& env, int p) {
  env.tx[p].enabled = false;
  env.dac[p].ready = 1.0;
  env.dac[p].stalled = false;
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

bool status_bit(HldEnv& env, int p, uint32_t bit) { return (env.rd(HLD_PATH_STATUS(p)) & bit) != 0; }

void wait_clear(HldEnv& env, int p, uint32_t bit, const std::string& what) {
  for (int i = 0; i < 400; i++) {
    if (!status_bit(env, p, bit)) return;
    env.run(10);
  }
  env.fail("path " + num(p) + ": " + what + " still set");
}

// ============================================================================
// Half-band interpolator
// ============================================================================

// Lane 1 from the interpolator formula of the specification, before sat16
const int64_t kHalfband[6] = {82377, -24393, 11479, -5541, 2387, -773};

int64_t lane1_unsaturated(const std::vector<HldTxRecord>& in, size_t k, bool q) {
  int64_t acc = 0;
  for (int j = 0; j < 6; j++) {
    const HldIq& early = in[k - j].sample;
    const HldIq& late = in[k + 1 + j].sample;
    acc += kHalfband[j] * (q ? int64_t(early.q) + late.q : int64_t(early.i) + late.i);
  }
  return (acc + (int64_t(1) << 16)) >> 17;
}

int64_t sat16(int64_t v) { return std::max<int64_t>(-32768, std::min<int64_t>(32767, v)); }

// Full-scale samples of alternating sign with random phase flips overshoot
// the interpolated lane both ways.
void test_hb_saturation(HldEnv& env) {
  int sign[kPaths] = {1, 1, 1, 1};
  std::function<HldIq()> random_source[kPaths];
  for (int p = 0; p < kPaths; p++) {
    random_source[p] = env.tx[p].source;
    env.tx[p].source = [&env, &sign, p]() {
      if (env.rng.chance(0.2)) sign[p] = -sign[p];
      sign[p] = -sign[p];
      return HldIq{sign[p] > 0 ? 32767 : -32768, sign[p] > 0 ? -32768 : 32767};
    };
    traffic(env, p, 0.0);
  }
  env.run(8000);
  for (int p = 0; p < kPaths; p++) {
    drain(env, p);
    env.tx[p].source = random_source[p];
  }

  for (int p = 0; p < kPaths; p++) {
    const auto& in = env.tx[p].accepted;
    const auto& out = env.dac[p].beats;
    env.check(in.size() == out.size(), "path " + num(p) + ": " + num(int64_t(in.size())) + " samples accepted, " +
                                           num(int64_t(out.size())) + " beats delivered");
    size_t n = std::min(in.size(), out.size());
    int64_t checked = 0, high = 0, low = 0, wrong = 0;
    for (size_t k = 5; k + 6 < n; k++) {
      // only where no empty sample lies inside the filter span
      bool contiguous = true;
      for (size_t m = k - 5; m < k + 6 && contiguous; m++)
        contiguous = in[m + 1].clock == in[m].clock + 1 && out[m + 1].clock == out[m].clock + 1;
      if (!contiguous) continue;
      int64_t i1 = lane1_unsaturated(in, k, false);
      int64_t q1 = lane1_unsaturated(in, k, true);
      for (int64_t v : {i1, q1}) {
        if (v > 32767) high++;
        if (v < -32768) low++;
      }
      if (out[k].s1.i != sat16(i1) || out[k].s1.q != sat16(q1) || out[k].s0.i != in[k].sample.i ||
          out[k].s0.q != in[k].sample.q) {
        if (wrong < 5)
          env.fail("path " + num(p) + ": beat " + num(int64_t(k)) + " lane 1 (" + num(out[k].s1.i) + ", " +
                   num(out[k].s1.q) + "), expected (" + num(sat16(i1)) + ", " + num(sat16(q1)) + ")");
        wrong++;
      }
      checked++;
    }
    env.check(wrong == 0, "path " + num(p) + ": " + num(wrong) + " beats differ from the interpolator formula");
    env.check(checked > 6000, "path " + num(p) + ": only " + num(checked) + " beats with a full filter span");
    env.check(high >= 100 && low >= 100, "path " + num(p) + ": lane 1 saturated " + num(high) + " times high and " +
                                             num(low) + " times low, 100 each needed");
    env.note("path " + num(p) + " beats " + num(checked) + " saturated high " + num(high) + " low " + num(low));
  }
}

// ============================================================================
// Interrupt sources of every path
// ============================================================================

void expect_raw(HldEnv& env, uint32_t bits, const std::string& what) {
  uint32_t raw = env.rd(HLD_IRQ_RAW);
  env.check(raw == bits, what + ": IRQ_RAW " + hld_hex(raw) + ", expected " + hld_hex(bits));
}

void test_irq_sources(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) traffic(env, p, 0.0);
  env.run(300);
  env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_ALL_MASK);
  env.wr_ok(HLD_IRQ_ENABLE, HLD_IRQ_ALL_MASK);
  expect_raw(env, 0, "no event");

  uint32_t all = 0;
  for (int p = 0; p < kPaths; p++) {
    // underflow
    settle(env);
    env.tx[p].pause_from = env.now() + 2;
    env.tx[p].pause_until = env.now() + 3;
    env.run(10);
    expect_raw(env, HLD_IRQ_UNDERFLOW(p), "UNDERFLOW(" + num(p) + ") alone");
    env.check(env.rd(HLD_IRQ_STATUS) == HLD_IRQ_UNDERFLOW(p), "UNDERFLOW(" + num(p) + ") in IRQ_STATUS");
    env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_UNDERFLOW(p));
    expect_raw(env, 0, "UNDERFLOW(" + num(p) + ") cleared");

    // swap done
    env.wr_ok(HLD_SWAP_REQ(p), 1);
    wait_clear(env, p, HLD_PATH_STATUS_SWAP_ARMED, "swap");
    expect_raw(env, HLD_IRQ_SWAP_DONE(p), "SWAP_DONE(" + num(p) + ") alone");
    env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_SWAP_DONE(p));
    wait_clear(env, p, HLD_PATH_STATUS_DPD_WRITE_BLOCKED, "write block");

    // carrier switch
    env.wr_ok(HLD_CFR_COMMIT(p), 1);
    wait_clear(env, p, HLD_PATH_STATUS_COMMIT_PENDING, "commit");
    env.run(5);
    expect_raw(env, HLD_IRQ_CFR_SWITCH(p), "CFR_SWITCH(" + num(p) + ") alone");
    env.wr_ok(HLD_IRQ_STATUS, HLD_IRQ_CFR_SWITCH(p));
    all |= HLD_IRQ_UNDERFLOW(p) | HLD_IRQ_SWAP_DONE(p) | HLD_IRQ_CFR_SWITCH(p);
  }

  // every source together, then a clear of flags that are not enabled
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.wr_ok(HLD_SWAP_REQ(p), 1);
    env.wr_ok(HLD_CFR_COMMIT(p), 1);
  }
  for (int p = 0; p < kPaths; p++) {
    wait_clear(env, p, HLD_PATH_STATUS_SWAP_ARMED, "swap");
    wait_clear(env, p, HLD_PATH_STATUS_COMMIT_PENDING, "commit");
  }
  env.run(10);
  expect_raw(env, all, "twelve sources together");
  uint32_t enabled = HLD_IRQ_SWAP_DONE(0) | HLD_IRQ_CFR_SWITCH(1) | HLD_IRQ_UNDERFLOW(2);
  env.wr_ok(HLD_IRQ_ENABLE, enabled);
  env.check(env.rd(HLD_IRQ_STATUS) == enabled, "IRQ_STATUS is IRQ_RAW masked by IRQ_ENABLE");
  for (int p = 0; p < kPaths; p++) traffic(env, p, 0.0);
  env.run(20);
  env.wr_ok(HLD_IRQ_STATUS, all & ~enabled);
  expect_raw(env, enabled, "clear of the flags that are not enabled");
  env.wr_ok(HLD_IRQ_STATUS, enabled);
  expect_raw(env, 0, "all flags cleared");
}

// ============================================================================
// Boundary rule changed while a swap is armed
// ============================================================================

void test_boundary_armed(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) traffic(env, p, 0.1);
  env.run(200);
  for (int p = 0; p < kPaths; p++) {
    uint32_t bank = env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_DPD_BANK;

    // a rule that has no boundary keeps the swap armed
    env.wr_ok(HLD_BOUNDARY_PERIOD(p), 50);
    env.wr_ok(HLD_BOUNDARY_OFFSET(p), 60);
    env.wr_ok(HLD_SWAP_REQ(p), 1);
    env.run(300);
    env.check(status_bit(env, p, HLD_PATH_STATUS_SWAP_ARMED), "path " + num(p) + ": swap taken without a boundary");

    // new rule while armed, which the swap then takes
    uint32_t period = uint32_t(env.rng.range(20, 200));
    env.wr_ok(HLD_BOUNDARY_PERIOD(p), period);
    env.wr_ok(HLD_BOUNDARY_OFFSET(p), uint32_t(env.rng.range(0, int(period) - 1)));
    wait_clear(env, p, HLD_PATH_STATUS_SWAP_ARMED, "swap");
    env.check((env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_DPD_BANK) != bank,
              "path " + num(p) + ": DPD_BANK did not change");
  }
  for (int p = 0; p < kPaths; p++) drain(env, p);
}

}  // namespace

void hld_add_unit_tests(std::vector<HldTestInfo>* list) {
  list->push_back({"hb_saturation", test_hb_saturation, false, true, {1, 2}, 100000});
  list->push_back({"irq_sources", test_irq_sources, false, true, {1}, 200000});
  list->push_back({"boundary_armed", test_boundary_armed, false, true, {1}, 100000});
}
