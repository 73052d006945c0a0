// ============================================================================
// hld_tb_slot.h : engine slot length that covers one job
// ============================================================================

#ifndef HLD_TB_SLOT_H
#define HLD_TB_SLOT_H

#include <cstdint>
#include <cstdlib>

#include "hld_engine_model.h"

// Latest capture end e of a capture that starts at once on a path that
// advances in every clock with every observed beat valid: settling from
// clock 6, then the observed window ENG_OBS_OFFSET clocks after the first
// transmit clock (the specification, section 6.2)
inline int64_t hld_capture_end_bound(uint32_t settle, uint32_t obs_offset) {
  return int64_t(HldEngineModel::kSelectClock) + int64_t(settle) + int64_t(obs_offset) + kHldEngBeats;
}

// Last clock of the work of a dispatch slot, alignment and accumulation
// included (section 6.3)
inline int64_t hld_work_end(int n, uint32_t settle, uint32_t obs_offset) {
  return hld_capture_end_bound(settle, obs_offset) + HldEngineModel::kAlignEnd + HldEngineModel::accumulate_clocks(n);
}

// Slot for n basis functions with 10 % and 2,000 clocks of margin, rounded
// up to 1,000. HLD_TB_ENG_SLOT replaces it, to find the slot the design needs.
inline uint32_t hld_work_slot(int n, uint32_t settle = 256, uint32_t obs_offset = 64) {
  const char* text = std::getenv("HLD_TB_ENG_SLOT");
  if (text) return uint32_t(std::strtoul(text, nullptr, 0));
  int64_t work = hld_work_end(n, settle, obs_offset);
  return uint32_t((work + work / 10 + 2000 + 999) / 1000 * 1000);
}

#endif
