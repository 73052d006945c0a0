// ============================================================================
// hld_engine_double.cpp : double-precision reference of the adaptation engine
// ============================================================================

#include "hld_engine_double.h"

#include <algorithm>
#include <cmath>

HldEngineDouble::HldEngineDouble(const HldEngineDoubleConfig& config) : config_(config) {
  applied_.assign(config_.basis.count, HldDcx(0.0, 0.0));
  gain_ref_ = config_.gain_ref;
}

void HldEngineDouble::set_applied(const std::vector<HldDcx>& c, int highest_bin) {
  applied_ = c;
  applied_.resize(config_.basis.count, HldDcx(0.0, 0.0));
  applied_bin_ = highest_bin;
}

int HldEngineDouble::bin(const HldDcx& sample) {
  // Same bins as the actuator, taken on the sample values rounded to the port grid
  double power = std::norm(sample) * 32768.0 * 32768.0;
  int index = (int)std::floor(std::sqrt(std::floor(power / 262144.0)));
  return std::min(63, index);
}

double HldEngineDouble::basis_value(int bin_index, int power) const {
  return std::pow((bin_index + 0.5) / 64.0, power);
}

std::vector<HldDcx> HldEngineDouble::actuate(const std::vector<HldDcx>& u, const std::vector<HldDcx>& c,
                                             int highest_bin) const {
  const HldEngBasis& basis = config_.basis;
  std::vector<HldDcx> v(u.size(), HldDcx(0.0, 0.0));
  for (size_t n = 0; n < u.size(); n++) {
    for (int j = 0; j < basis.count; j++) {
      int t = basis.term[j];
      int m = basis.sig_delay[t], l = basis.env_delay[t];
      if ((int)n < m || (int)n < l) continue;
      int b = std::min(bin(u[n - l]), highest_bin);
      v[n] += c[j] * u[n - m] * basis_value(b, basis.power[j]);
    }
  }
  return v;
}

std::vector<HldDcx> HldEngineDouble::shift(const std::vector<HldDcx>& y, double delay, int length) {
  std::vector<HldDcx> out(length, HldDcx(0.0, 0.0));
  const int half = 32;
  for (int n = 0; n < length; n++) {
    double t = n + delay;
    int centre = (int)std::floor(t);
    HldDcx acc = 0.0;
    double norm = 0.0;
    for (int k = -half + 1; k <= half; k++) {
      int m = centre + k;
      if (m < 0 || m >= (int)y.size()) continue;
      double x = t - m;
      double sinc = std::fabs(x) < 1e-12 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
      double w = 0.42 + 0.5 * std::cos(M_PI * x / half) + 0.08 * std::cos(2.0 * M_PI * x / half);
      acc += y[m] * sinc * w;
      norm += sinc * w;
    }
    out[n] = norm != 0.0 ? acc / norm : acc;
  }
  return out;
}

std::vector<HldDcx> HldEngineDouble::solve(const std::vector<HldDcx>& a, const std::vector<HldDcx>& b, int count,
                                           double lambda, bool* ok, const std::vector<HldDcx>* centre) {
  *ok = true;
  std::vector<double> scale(count);
  for (int i = 0; i < count; i++) {
    double d = a[i * count + i].real();
    if (d <= 0.0) {
      *ok = false;
      return {};
    }
    scale[i] = 1.0 / std::sqrt(d);
  }

  // Equilibrated Cholesky in long double
  using Lcx = std::complex<long double>;
  std::vector<Lcx> at(count * count), l(count * count, Lcx(0, 0));
  for (int i = 0; i < count; i++)
    for (int j = 0; j < count; j++) at[i * count + j] = Lcx(a[i * count + j]) * (long double)(scale[i] * scale[j]);
  // The ridge is lambda of the diagonal after the power-of-4 equilibration of the solver, which lies in
  // [1/4, 1) of the exact unit diagonal, so each entry gets lambda * 4^e / d.
  std::vector<long double> ridge(count);
  for (int i = 0; i < count; i++) {
    long double d = a[i * count + i].real(), bound = 1.0L;
    int e = 0;
    while (d >= bound) bound *= 4.0L, e++;
    while (d < bound / 4.0L) bound /= 4.0L, e--;
    ridge[i] = (long double)lambda * bound / d;
    at[i * count + i] += ridge[i];
  }

  for (int j = 0; j < count; j++) {
    long double d = at[j * count + j].real();
    for (int k = 0; k < j; k++) d -= std::norm(l[j * count + k]);
    if (d <= 0) {
      *ok = false;
      return {};
    }
    long double root = std::sqrt(d);
    l[j * count + j] = root;
    for (int i = j + 1; i < count; i++) {
      Lcx acc = at[i * count + j];
      for (int k = 0; k < j; k++) acc -= l[i * count + k] * std::conj(l[j * count + k]);
      l[i * count + j] = acc / root;
    }
  }
  std::vector<Lcx> w(count), x(count);
  for (int i = 0; i < count; i++) {
    Lcx acc = Lcx(b[i]) * (long double)scale[i];
    if (centre) acc += Lcx((*centre)[i]) * (ridge[i] / (long double)scale[i]);
    for (int k = 0; k < i; k++) acc -= l[i * count + k] * w[k];
    w[i] = acc / l[i * count + i].real();
  }
  for (int i = count - 1; i >= 0; i--) {
    Lcx acc = w[i];
    for (int k = i + 1; k < count; k++) acc -= std::conj(l[k * count + i]) * x[k];
    x[i] = acc / l[i * count + i].real();
  }
  std::vector<HldDcx> c(count);
  for (int i = 0; i < count; i++) c[i] = HldDcx((double)x[i].real(), (double)x[i].imag()) * scale[i];
  return c;
}

HldEngineDoubleStep HldEngineDouble::step(const std::vector<HldDcx>& u, const std::vector<HldDcx>& y) {
  HldEngineDoubleStep out;
  const HldEngBasis& basis = config_.basis;
  const int count = basis.count;

  // Lag and fractional delay: coarse peak, then a golden-section search on the exact correlation
  auto correlation = [&](double delay) {
    std::vector<HldDcx> ys = shift(y, delay, kHldEngCorrLen);
    HldDcx acc = 0.0;
    for (int n = 0; n < kHldEngCorrLen; n++) acc += u[n] * std::conj(ys[n]);
    return std::abs(acc);
  };
  int best = 0;
  double best_value = -1.0;
  for (int lag = 0; lag < kHldEngCorrLags; lag++) {
    HldDcx acc = 0.0;
    for (int n = 0; n < kHldEngCorrLen; n++) acc += u[n] * std::conj(y[n + lag]);
    if (std::abs(acc) > best_value) {
      best_value = std::abs(acc);
      best = lag;
    }
  }
  double eu = 0.0, ey = 0.0;
  for (int n = 0; n < kHldEngCorrLen; n++) {
    eu += std::norm(u[n]);
    ey += std::norm(y[n + 32]);
  }
  if (best < 4 || best > 60 || best_value < config_.corr_min * std::sqrt(eu * ey)) return out;
  double low = best - 1.0, high = best + 1.0;
  const double ratio = (std::sqrt(5.0) - 1.0) / 2.0;
  for (int k = 0; k < 40; k++) {
    double a = high - ratio * (high - low), b = low + ratio * (high - low);
    if (correlation(a) > correlation(b))
      high = b;
    else
      low = a;
  }
  out.lag = best;
  out.estimate = 0.5 * (low + high);
  out.aligned = true;

  // Held delay, same window rule as the engine
  if (held_ && std::abs(best - (int)std::floor(held_delay_ + 0.5)) <= 1) {
    out.delay = held_delay_;
  } else {
    held_ = true;
    held_delay_ = out.estimate;
    out.delay = out.estimate;
    out.acquired = true;
  }

  // Gain, error and NMSE
  std::vector<HldDcx> ya = shift(y, out.delay, kHldEngAlignLen);
  HldDcx cg = 0.0;
  double eya = 0.0;
  for (int n = 0; n < kHldEngAlignLen; n++) {
    cg += u[n] * std::conj(ya[n]);
    eya += std::norm(ya[n]);
  }
  if (gain_ref_ == 0.0) gain_ref_ = std::abs(cg) / eya;
  out.gain = std::polar(gain_ref_, std::arg(cg));
  std::vector<HldDcx> e(kHldEngAlignLen);
  double ee = 0.0, eu2 = 0.0;
  for (int n = 0; n < kHldEngAlignLen; n++) {
    e[n] = out.gain * ya[n] - u[n];
    ee += std::norm(e[n]);
    eu2 += std::norm(u[n]);
  }
  out.nmse_db = 10.0 * std::log10(ee / eu2);
  if (count == 0) return out;

  // Normal equations
  std::vector<int> bins(kHldEngAlignLen);
  int highest = 0;
  for (int n = 0; n < kHldEngAlignLen; n++) {
    bins[n] = bin(u[n]);
    highest = std::max(highest, bins[n]);
  }
  out.highest_bin = highest;
  std::vector<HldDcx> a(count * count, 0.0), b(count, 0.0), phi(count), phif(count);
  for (int n = 3; n < kHldEngAlignLen; n++) {
    HldDcx xa = 0.0;
    for (int j = 0; j < count; j++) {
      int t = basis.term[j];
      const HldDcx& s = u[n - basis.sig_delay[t]];
      int bj = bins[n - basis.env_delay[t]];
      phi[j] = s * basis_value(bj, basis.power[j]);
      phif[j] = s * basis_value(std::min(bj, applied_bin_), basis.power[j]);
      xa += applied_[j] * phif[j];
    }
    HldDcx z = xa - config_.mu * e[n];
    for (int i = 0; i < count; i++) {
      for (int j = 0; j < count; j++) a[i * count + j] += std::conj(phi[i]) * phi[j];
      b[i] += std::conj(phi[i]) * z;
    }
  }
  bool ok = false;
  out.cn = solve(a, b, count, config_.lambda, &ok, &applied_);
  out.solved = ok;
  if (ok) set_applied(out.cn, hld_eng_fill_bin(highest));
  return out;
}
