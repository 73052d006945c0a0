// ============================================================================
// hld_double_model.h : double-precision reference of one path
// ============================================================================

#ifndef HLD_DOUBLE_MODEL_H
#define HLD_DOUBLE_MODEL_H

#include <complex>
#include <cstdint>
#include <vector>

using HldComplex = std::complex<double>;

struct HldDoubleCarrier {
  bool enable = false;
  int32_t freq = 0;
  double weight = 0.0;
  double proto[25] = {};
};

struct HldDoubleConfig {
  double thresh[2] = {0.0, 0.0};
  HldDoubleCarrier carrier[2];

  bool dpd_valid = false;
  bool term_enable[8] = {};
  int sig_delay[8] = {};
  int env_delay[8] = {};
  HldComplex lut[8][64];
};

struct HldDoubleStats {
  uint64_t pulses[2] = {0, 0};
  uint64_t clips[2] = {0, 0};
};

class HldDoubleModel {
 public:
  explicit HldDoubleModel(const HldDoubleConfig& config);

  const std::vector<HldComplex>& pulse() const { return pulse_; }

  // Stage output for one crest reduction stage over a whole sequence
  std::vector<HldComplex> cfr_stage(const std::vector<HldComplex>& x, int stage, HldDoubleStats* stats) const;
  // Half-band output at the DAC rate, u(2s) and u(2s+1)
  std::vector<HldComplex> halfband(const std::vector<HldComplex>& x) const;
  std::vector<HldComplex> actuator(const std::vector<HldComplex>& u) const;

  // Whole path, output v at the DAC rate
  std::vector<HldComplex> run(const std::vector<HldComplex>& x, HldDoubleStats* stats,
                              std::vector<HldComplex>* cfr_out = nullptr) const;

 private:
  HldDoubleConfig config_;
  std::vector<HldComplex> pulse_;
};

#endif
