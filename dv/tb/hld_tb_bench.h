// ============================================================================
// hld_tb_bench.h : shared setup of the engine test benches
// ============================================================================
#ifndef HLD_TB_BENCH_H
#define HLD_TB_BENCH_H

#include <cstdint>
#include <memory>
#include <vector>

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

#endif
