// ============================================================================
// hld_engine_double.h : double-precision reference of the adaptation engine
// ============================================================================

#ifndef HLD_ENGINE_DOUBLE_H
#define HLD_ENGINE_DOUBLE_H

#include <complex>
#include <vector>

#include "hld_engine_model.h"

using HldDcx = std::complex<double>;

struct HldEngineDoubleConfig {
  HldEngBasis basis;
  double mu = 1.0;
  // Regularization relative to the equilibrated unit diagonal
  double lambda = 0.0;
  double corr_min = 0.25;
  // Loop gain magnitude, 0 latches at the first capture
  double gain_ref = 0.0;
};

struct HldEngineDoubleStep {
  bool aligned = false;
  int lag = 0;
  double estimate = 0.0;
  double delay = 0.0;
  bool acquired = false;
  HldDcx gain;
  double nmse_db = 0.0;
  int highest_bin = 0;
  bool solved = false;
  std::vector<HldDcx> cn;
};

class HldEngineDouble {
 public:
  explicit HldEngineDouble(const HldEngineDoubleConfig& config);

  // Coefficients of the set applied during the next capture and its highest bin
  void set_applied(const std::vector<HldDcx>& c, int highest_bin);
  const std::vector<HldDcx>& applied() const { return applied_; }
  int applied_bin() const { return applied_bin_; }
  double gain_ref() const { return gain_ref_; }
  bool delay_held() const { return held_; }
  double held_delay() const { return held_delay_; }
  void clear_held_delay() { held_ = false; }

  // One capture of 4,096 samples each, u at the actuator input and y observed. On success the solved
  // vector becomes the applied set.
  HldEngineDoubleStep step(const std::vector<HldDcx>& u, const std::vector<HldDcx>& y);

  // Actuator with the tables of a vector, no rounding
  std::vector<HldDcx> actuate(const std::vector<HldDcx>& u, const std::vector<HldDcx>& c, int highest_bin) const;

  // Least squares on the equilibrated normal equations, A Hermitian given in full
  // centre: the regularization pulls towards this vector, zero when null
  static std::vector<HldDcx> solve(const std::vector<HldDcx>& a, const std::vector<HldDcx>& b, int count,
                                   double lambda, bool* ok, const std::vector<HldDcx>* centre = nullptr);

  // Exact fractional delay, v(n) = y(n + delay) by a 64-tap windowed sinc
  static std::vector<HldDcx> shift(const std::vector<HldDcx>& y, double delay, int length);

 private:
  static int bin(const HldDcx& sample);
  double basis_value(int bin_index, int power) const;

  HldEngineDoubleConfig config_;
  std::vector<HldDcx> applied_;
  int applied_bin_ = 63;
  double gain_ref_ = 0.0;
  bool held_ = false;
  double held_delay_ = 0.0;
};

#endif
