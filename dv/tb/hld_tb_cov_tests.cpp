// ============================================================================
// hld_tb_cov_tests.cpp : directed tests for coverage holes
// ============================================================================

#include <cmath>
#include <string>
#include <vector>

#include "hld_tb_tests.h"

namespace {

std::string num(int64_t v) { return std::to_string(v); }

void settle(HldEnv& env) { env.run_until([&]() { return env.axi_idle(); }, 20000, "AXI4-Lite queue"); }

HldIq peak_sample(HldRng& rng) {
  double phase = rng.u32() * (2 * M_PI / 4294967296.0);
  double mag = 20000.0 + (rng.u32() % 12000);
  return HldIq{int32_t(std::lround(mag * std::cos(phase))), int32_t(std::lround(mag * std::sin(phase)))};
}

HldIq quiet_sample(HldRng& rng) { return HldIq{int32_t(rng.range(-1500, 1500)), int32_t(rng.range(-1500, 1500))}; }

void wait_commit(HldEnv& env, int p) {
  for (int i = 0; i < 200; i++) {
    if (!(env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_COMMIT_PENDING)) return;
    env.run(20);
  }
  env.fail("path " + num(p) + ": commit still pending");
}

void drain_all(HldEnv& env) {
  for (int p = 0; p < 4; p++) {
    env.dac[p].ready = 1.0;
    env.tx[p].enabled = false;
  }
  env.run(HLD_LATENCY_CLOCKS + 200);
}

// ============================================================================
// Pulse weight at its ceiling
// ============================================================================

// A prototype centre of 1 makes D equal to the budget, so b * 2^32 / D
// reaches 2^32 and the weight must saturate at 2^32 - 1.
void test_cov_weight_ceiling(HldEnv& env) {
  const int p = 2;
  for (int q = 0; q < 4; q++) {
    env.tx[q].enabled = true;
    env.tx[q].gap = 0.0;
    env.dac[q].ready = 1.0;
    env.tx[q].source = [&env]() { return quiet_sample(env.rng); };
  }

  env.wr_ok(HLD_CFR_THRESH1(p), 9000);
  env.wr_ok(HLD_CFR_THRESH2(p), 9000);
  env.wr_ok(HLD_CAR_CTRL(p, 0), HLD_CAR_CTRL_ENABLE);
  env.wr_ok(HLD_CAR_FREQ(p, 0), 0x0800);
  env.wr_ok(HLD_CAR_WEIGHT(p, 0), 3500);
  env.wr_ok(HLD_CAR_PROTO(p, 0, 0), 1);
  for (uint32_t k = 1; k < HLD_PROTO_LEN; k++) env.wr_ok(HLD_CAR_PROTO(p, 0, k), (k % 2) ? 40u : uint32_t(-25) & 0xFFFF);
  env.wr_ok(HLD_CAR_CTRL(p, 1), 0);
  env.wr_ok(HLD_CFR_COMMIT(p), 1);
  wait_commit(env, p);
  env.check((env.rd(HLD_PATH_STATUS(p)) & HLD_PATH_STATUS_CFR_ACTIVE) != 0, "bank with D = 1 * budget is null");

  // peaks through the saturated pulse
  uint32_t pulses = env.rd(HLD_CFR1_PULSE_COUNT(p));
  env.tx[p].source = [&env]() { return env.rng.chance(0.2) ? peak_sample(env.rng) : quiet_sample(env.rng); };
  env.run(3000);
  env.tx[p].source = [&env]() { return quiet_sample(env.rng); };
  settle(env);
  env.check(env.rd(HLD_CFR1_PULSE_COUNT(p)) > pulses, "no pulse placed with the saturated weight");
  drain_all(env);
}

}  // namespace

void hld_add_coverage_tests(std::vector<HldTestInfo>* list) {
  list->push_back({"cov_weight_ceiling", test_cov_weight_ceiling, true, false, {1}, 100000});
}
