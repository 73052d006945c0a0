// ============================================================================
// hld_tb_solve_watch.h : solve-slot clocks measured by register polling
// ============================================================================

#ifndef HLD_TB_SOLVE_WATCH_H
#define HLD_TB_SOLVE_WATCH_H

#include <algorithm>
#include <cstdint>
#include <string>

#include "hld_engine_model.h"
#include "hld_tb_env.h"

// One register read and the clock in which its data was sampled
struct HldSampled {
  int64_t clock;
  uint32_t value;
};

inline HldSampled hld_sample(HldEnv& env, uint32_t addr) {
  auto op = env.post_read(addr, 0, true);
  env.wait(op);
  return HldSampled{op->ar_hs + 1, op->rdata};
}

// Solve busy stretch of path 0 in ENG_STATUS and the samples of JOB_STATUS
// around its committed outcome, in clocks of the solve slot
struct HldSolveWatch {
  int64_t busy_first = -1;
  int64_t busy_last = -1;
  int64_t idle_after = -1;
  int64_t status_old = -1;
  int64_t status_new = -1;
};

// Polls from now until clock stop, with clocks counted from base
inline HldSolveWatch hld_watch_solve(HldEnv& env, int64_t base, int64_t stop, bool commit) {
  HldSolveWatch w;
  while (env.now() < stop) {
    HldSampled status = hld_sample(env, HLD_ENG_STATUS);
    bool busy = ((status.value >> 5) & 1) && ((status.value >> 3) & 3) == 0;
    if (busy && w.busy_first < 0) w.busy_first = status.clock - base;
    if (busy) w.busy_last = status.clock - base;
    if (!busy && w.busy_last >= 0 && w.idle_after < 0) w.idle_after = status.clock - base;
    if (commit && w.status_new < 0) {
      HldSampled job = hld_sample(env, HLD_JOB_STATUS(0));
      if ((job.value & 0xF) == kHldOutCommitted) w.status_new = job.clock - base;
      else w.status_old = job.clock - base;
    }
    if (w.idle_after >= 0 && (!commit || w.status_new >= 0)) break;
  }
  return w;
}

// JOB_STATUS of path 0 polled until it shows the outcome or clock stop
inline HldSolveWatch hld_watch_outcome(HldEnv& env, int64_t base, int64_t stop, int outcome) {
  HldSolveWatch w;
  while (env.now() < stop && w.status_new < 0) {
    HldSampled job = hld_sample(env, HLD_JOB_STATUS(0));
    if (int(job.value & 0xF) == outcome) w.status_new = job.clock - base;
    else w.status_old = job.clock - base;
  }
  return w;
}

inline std::string hld_watch_text(const HldSolveWatch& w) {
  return "busy " + std::to_string(w.busy_first) + "-" + std::to_string(w.busy_last) + ", idle at " +
         std::to_string(w.idle_after) + ", JOB_STATUS old at " + std::to_string(w.status_old) + ", committed at " +
         std::to_string(w.status_new);
}

// A status field shows an event of clock E from a clock in E .. E + 3, so a
// sample without it at clock o and one with it at clock n give E in o - 2 .. n.
inline int64_t hld_event_first(const HldSolveWatch& w) { return std::max<int64_t>(w.status_old - 2, 0); }

#endif
