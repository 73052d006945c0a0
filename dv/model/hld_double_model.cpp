// ============================================================================
// hld_double_model.cpp : double-precision reference of one path
// ============================================================================

#include "hld_double_model.h"

#include <algorithm>
#include <cmath>

namespace {

const double kHalfband[6] = {82377.0, -24393.0, 11479.0, -5541.0, 2387.0, -773.0};

double clamp16(double value) { return std::min(32767.0, std::max(-32768.0, value)); }

HldComplex sat(const HldComplex& value) { return HldComplex(clamp16(value.real()), clamp16(value.imag())); }

}  // namespace

HldDoubleModel::HldDoubleModel(const HldDoubleConfig& config) : config_(config), pulse_(48, HldComplex(0.0, 0.0)) {
  // Pulse with real weights
  double denom = 0.0;
  bool any = false;
  for (const HldDoubleCarrier& car : config_.carrier) {
    if (!car.enable) continue;
    any = true;
    denom += car.weight * car.proto[0];
  }
  if (!any || denom <= 0.0) {
    pulse_.clear();
    return;
  }

  for (int k = 0; k < 48; k++) {
    int d = k - 24;
    HldComplex sum(0.0, 0.0);
    for (const HldDoubleCarrier& car : config_.carrier) {
      if (!car.enable) continue;
      double phase = 2.0 * M_PI * car.freq * d / 65536.0;
      sum += (car.weight / denom) * car.proto[std::abs(d)] * std::polar(1.0, phase);
    }
    pulse_[k] = sum;
  }
  pulse_[24] = HldComplex(1.0, 0.0);
}

std::vector<HldComplex> HldDoubleModel::cfr_stage(const std::vector<HldComplex>& x, int stage,
                                                  HldDoubleStats* stats) const {
  const size_t n_total = x.size();
  std::vector<HldComplex> y(x);
  double thresh = config_.thresh[stage];
  if (pulse_.empty() || thresh <= 0.0) return y;

  auto power = [&](long n) { return (n < 0 || n >= (long)n_total) ? 0.0 : std::norm(x[n]); };

  long busy_until[8];
  for (long& b : busy_until) b = -1000;

  for (long n = 0; n < (long)n_total; n++) {
    double p = power(n);
    if (!(p > thresh * thresh && p >= power(n - 1) && p > power(n + 1))) continue;

    // Exact excess
    HldComplex e = x[n] * (1.0 - thresh / std::abs(x[n]));

    int gen = -1;
    for (int g = 0; g < 8; g++) {
      if (n >= busy_until[g]) {
        gen = g;
        break;
      }
    }
    if (gen >= 0) {
      busy_until[gen] = n + 48;
      if (stats) stats->pulses[stage]++;
      for (int j = 0; j < 48; j++) {
        long m = n - 24 + j;
        if (m >= 0 && m < (long)n_total) y[m] -= e * pulse_[j];
      }
    } else {
      if (stats) stats->clips[stage]++;
      y[n] -= e;
    }
  }

  for (HldComplex& value : y) value = sat(value);
  return y;
}

std::vector<HldComplex> HldDoubleModel::halfband(const std::vector<HldComplex>& x) const {
  const long n_total = (long)x.size();
  auto at = [&](long n) { return (n < 0 || n >= n_total) ? HldComplex(0.0, 0.0) : x[n]; };

  std::vector<HldComplex> u(2 * n_total);
  for (long s = 0; s < n_total; s++) {
    HldComplex sum(0.0, 0.0);
    for (int j = 0; j < 6; j++) sum += kHalfband[j] * (at(s - j) + at(s + 1 + j));
    u[2 * s] = x[s];
    u[2 * s + 1] = sat(sum / 131072.0);
  }
  return u;
}

std::vector<HldComplex> HldDoubleModel::actuator(const std::vector<HldComplex>& u) const {
  if (!config_.dpd_valid) return u;
  const long n_total = (long)u.size();
  auto at = [&](long n) { return n < 0 ? HldComplex(0.0, 0.0) : u[n]; };
  auto idx = [&](long n) { return std::min(63, (int)std::floor(std::abs(at(n)) / 512.0)); };

  std::vector<HldComplex> v(n_total);
  for (long n = 0; n < n_total; n++) {
    HldComplex sum(0.0, 0.0);
    for (int t = 0; t < 8; t++) {
      if (!config_.term_enable[t]) continue;
      sum += at(n - config_.sig_delay[t]) * config_.lut[t][idx(n - config_.env_delay[t])];
    }
    v[n] = sat(sum);
  }
  return v;
}

std::vector<HldComplex> HldDoubleModel::run(const std::vector<HldComplex>& x, HldDoubleStats* stats,
                                            std::vector<HldComplex>* cfr_out) const {
  std::vector<HldComplex> stage1 = cfr_stage(x, 0, stats);
  std::vector<HldComplex> stage2 = cfr_stage(stage1, 1, stats);
  if (cfr_out) *cfr_out = stage2;
  return actuator(halfband(stage2));
}
