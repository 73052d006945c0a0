// ============================================================================
// hld_case.h : waveform case loader and model drivers
// ============================================================================

#ifndef HLD_CASE_H
#define HLD_CASE_H

#include <string>
#include <vector>

#include "hld_double_model.h"
#include "hld_tx_model.h"

struct HldCase {
  std::vector<HldIq> input;
  HldCfrShadow shadow;
  double rms = 0.0;
};

struct HldFixedRun {
  std::vector<HldIq> dac0;
  std::vector<HldIq> dac1;
  uint32_t pulses[2] = {0, 0};
  uint32_t clips[2] = {0, 0};
};

// Returns an empty string or the reason for failure
std::string hld_load_case(const std::string& dir, HldCase* result);

HldDoubleConfig hld_double_config(const HldCfrShadow& shadow);

// Programs the shadow, commits, waits for the switch and streams the input
// through an always-ready DAC
std::string hld_run_fixed(const HldCase& input, HldFixedRun* result);

#endif
