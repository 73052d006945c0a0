// ============================================================================
// hld_tb_obs.cpp : PA chain, observation switch and measurements
// ============================================================================

#include "hld_tb_obs.h"

#include <algorithm>
#include <cmath>

// ============================================================================
// Observation chain
// ============================================================================
#if HLD_TB_HAVE_PA_CHAIN
struct HldObsChain::Parts {
  std::unique_ptr<HldPaPath> pa[4];
  HldObsReceiver receiver;
};
#else
struct HldObsChain::Parts {};
#endif

HldObsChain::HldObsChain(uint64_t seed) : rng_(seed ^ 0x5EEDu) {}

HldObsChain::~HldObsChain() {}

void HldObsChain::setup(bool gmp, double transient_samples) {
  parts_.reset(new Parts);
  for (int p = 0; p < 4; p++) set_pa(p, gmp);
#if HLD_TB_HAVE_PA_CHAIN
  parts_->receiver.settle_samples = transient_samples;
#else
  (void)transient_samples;
#endif
  line_.assign(size_t(std::max(1, cable_delay)), HldObsPortsIn{false, {0, 0}, {0, 0}});
  line_head_ = 0;
  enabled = true;
}

void HldObsChain::set_pa(int path, bool gmp, double gain_scale, double phase) {
#if HLD_TB_HAVE_PA_CHAIN
  HldPaParams params = hld_pa_params(path, point);
  params.loop_delay += delay_step[path];
  if (!gmp) {
    // linear part of the same amplifier
    HldCx linear = params.coef[0][0];
    for (auto& row : params.coef)
      for (HldCx& c : row) c = 0.0;
    for (HldCx& c : params.lag) c = 0.0;
    params.coef[0][0] = linear;
  }
  for (auto& row : params.coef)
    for (HldCx& c : row) c *= std::polar(gain_scale, phase);
  for (HldCx& c : params.lag) c *= std::polar(gain_scale, phase);
  parts_->pa[path].reset(new HldPaPath(params));
#else
  (void)path, (void)gmp, (void)gain_scale, (void)phase;
#endif
}

HldObsPortsIn HldObsChain::output() const {
  if (line_.empty()) return HldObsPortsIn{false, {0, 0}, {0, 0}};
  return line_[line_head_];
}

uint64_t HldObsChain::saturated() const {
#if HLD_TB_HAVE_PA_CHAIN
  return parts_ ? parts_->receiver.saturated() : 0;
#else
  return 0;
#endif
}

void HldObsChain::set_cable_delay(int clocks) {
  cable_delay = clocks;
  line_.assign(size_t(std::max(1, cable_delay)), HldObsPortsIn{false, {0, 0}, {0, 0}});
  line_head_ = 0;
}

void HldObsChain::record_tap(int path, const HldIq lane[2], uint32_t index) {
  if (!recording[path]) return;
  tap_index[path].push_back(index);
  taps[path].push_back(HldCx(lane[0].i, lane[0].q) / 32768.0);
  taps[path].push_back(HldCx(lane[1].i, lane[1].q) / 32768.0);
}

void HldObsChain::clock(int64_t now, const bool beat[4], const HldIq s0[4], const HldIq s1[4], uint32_t sel) {
  if (sel != sel_ || switches.empty()) {
    if (sel != sel_) since_switch_ = 0;
    sel_ = sel;
    switches.push_back({now, sel});
  }
  if (on_clock) on_clock(now, sel_, since_switch_);
  since_switch_++;
#if HLD_TB_HAVE_PA_CHAIN
  if (!parts_) return;
  const HldPaPath* paths[4];
  for (int p = 0; p < 4; p++) {
    parts_->pa[p]->clock(beat[p], s0[p], s1[p]);
    paths[p] = parts_->pa[p].get();
    if (recording[p]) {
      pa_out[p].push_back(parts_->pa[p]->delayed(0));
      pa_out[p].push_back(parts_->pa[p]->delayed(1));
    }
  }
  parts_->receiver.feedback = vanish[sel_] ? 0.0 : overdrive[sel_];
  HldObsPortsIn out{false, {0, 0}, {0, 0}};
  parts_->receiver.clock(sel_, paths, &out.tvalid, &out.s0, &out.s1);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  out.tvalid = out.tvalid && (valid >= 1.0 || uniform(rng_) < valid);
  line_[line_head_] = out;
  line_head_ = (line_head_ + 1) % line_.size();
#else
  (void)beat, (void)s0, (void)s1;
#endif
}

// ============================================================================
// Measurements
// ============================================================================
namespace {

void fft(std::vector<HldCx>& a, bool inverse) {
  size_t n = a.size();
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(a[i], a[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    double angle = 2 * M_PI / double(len) * (inverse ? 1 : -1);
    HldCx wl(std::cos(angle), std::sin(angle));
    for (size_t i = 0; i < n; i += len) {
      HldCx w(1, 0);
      for (size_t k = 0; k < len / 2; k++) {
        HldCx u = a[i + k], v = a[i + k + len / 2] * w;
        a[i + k] = u + v;
        a[i + k + len / 2] = u - v;
        w *= wl;
      }
    }
  }
}

// Gaussian elimination with partial pivoting on a small complex system
std::vector<HldCx> solve(std::vector<std::vector<HldCx>> a, std::vector<HldCx> b) {
  size_t n = b.size();
  for (size_t c = 0; c < n; c++) {
    size_t best = c;
    for (size_t r = c + 1; r < n; r++)
      if (std::abs(a[r][c]) > std::abs(a[best][c])) best = r;
    std::swap(a[c], a[best]);
    std::swap(b[c], b[best]);
    if (std::abs(a[c][c]) == 0.0) continue;
    for (size_t r = c + 1; r < n; r++) {
      HldCx f = a[r][c] / a[c][c];
      for (size_t k = c; k < n; k++) a[r][k] -= f * a[c][k];
      b[r] -= f * b[c];
    }
  }
  std::vector<HldCx> x(n);
  for (size_t c = n; c-- > 0;) {
    HldCx s = b[c];
    for (size_t k = c + 1; k < n; k++) s -= a[c][k] * x[k];
    x[c] = std::abs(a[c][c]) == 0.0 ? HldCx(0, 0) : s / a[c][c];
  }
  return x;
}

}  // namespace

double hld_tb_aclr_db(const std::vector<HldCx>& x, double fs, double bw) {
  const size_t nfft = 4096;
  if (x.size() < nfft) return 0.0;
  std::vector<double> psd(nfft, 0.0);
  for (size_t start = 0; start + nfft <= x.size(); start += nfft / 2) {
    std::vector<HldCx> block(nfft);
    for (size_t k = 0; k < nfft; k++) block[k] = x[start + k] * (0.5 - 0.5 * std::cos(2 * M_PI * double(k) / nfft));
    fft(block, false);
    for (size_t k = 0; k < nfft; k++) psd[k] += std::norm(block[k]);
  }
  auto channel = [&](double centre) {
    double sum = 0.0;
    for (size_t k = 0; k < nfft; k++) {
      double f = (k < nfft / 2 ? double(k) : double(k) - double(nfft)) * fs / nfft;
      if (std::abs(f - centre) <= bw / 2) sum += psd[k];
    }
    return sum;
  };
  double own = channel(0.0);
  double worst = std::max(channel(-bw), channel(bw));
  return 10.0 * std::log10(worst / own);
}

namespace {

// residual over the fit of y[k] by u[k - lag - i], i = 0 .. taps - 1, for k
// in first .. n - 1
double fir_residual_db(const std::vector<HldCx>& u, const std::vector<HldCx>& y, size_t lag, size_t taps,
                       size_t first, size_t n) {
  std::vector<std::vector<HldCx>> a(taps, std::vector<HldCx>(taps, HldCx(0, 0)));
  std::vector<HldCx> b(taps, HldCx(0, 0));
  for (size_t k = first; k < n; k++)
    for (size_t i = 0; i < taps; i++) {
      HldCx ui = u[k - lag - i];
      for (size_t j = 0; j < taps; j++) a[i][j] += std::conj(ui) * u[k - lag - j];
      b[i] += std::conj(ui) * y[k];
    }
  std::vector<HldCx> h = solve(a, b);
  double err = 0.0, sig = 0.0;
  for (size_t k = first; k < n; k++) {
    HldCx fit(0, 0);
    for (size_t i = 0; i < taps; i++) fit += h[i] * u[k - lag - i];
    err += std::norm(y[k] - fit);
    sig += std::norm(fit);
  }
  return sig > 0.0 && err > 0.0 ? 10.0 * std::log10(err / sig) : -400.0;
}

}  // namespace

HldTbNmse hld_tb_nmse(const std::vector<HldCx>& u, const std::vector<HldCx>& y, int max_lag) {
  const size_t taps = size_t(kHldTbNmseTaps), half = taps / 2;
  HldTbNmse out;
  size_t n = std::min(u.size(), y.size()), first = size_t(max_lag);
  if (max_lag < int(taps) + 1 || n <= first + taps) return out;

  // Every placement is fitted on the same samples, so that the residuals
  // compare. A best placement at either end of the range may lie outside it.
  double best = 0.0;
  for (size_t centre = half; centre + half <= size_t(max_lag); centre++) {
    double db = fir_residual_db(u, y, centre - half, taps, first, n);
    if (out.lag < 0 || db < best) {
      best = db;
      out.lag = int(centre);
    }
  }
  out.db = best;
  out.inside = out.lag > int(half) && out.lag + int(half) < max_lag;
  return out;
}

std::vector<HldIq> hld_tb_multitone(uint64_t seed, int n, double fs, double edge_hz, double rms, double papr_db) {
  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> phase(0.0, 2 * M_PI);
  std::vector<HldCx> spectrum(size_t(n), HldCx(0, 0));
  for (int k = 1; k < n; k++) {
    double f = (k < n / 2 ? k : k - n) * fs / n;
    if (std::abs(f) <= edge_hz) spectrum[size_t(k)] = std::polar(1.0, phase(rng));
  }
  fft(spectrum, true);

  // Crest limit
  for (int round = 0; papr_db > 0.0 && round < 8; round++) {
    double power = 0.0;
    for (auto& v : spectrum) power += std::norm(v);
    double limit = std::sqrt(power / n) * std::pow(10.0, papr_db / 20.0);
    for (auto& v : spectrum)
      if (std::abs(v) > limit) v *= limit / std::abs(v);
    fft(spectrum, false);
    for (int k = 0; k < n; k++) {
      double f = (k < n / 2 ? k : k - n) * fs / n;
      if (std::abs(f) > edge_hz) spectrum[size_t(k)] = 0.0;
    }
    fft(spectrum, true);
  }

  double power = 0.0;
  for (auto& v : spectrum) power += std::norm(v);
  double scale = rms / std::sqrt(power / n);
  std::vector<HldIq> out(static_cast<size_t>(n));
  for (int k = 0; k < n; k++) {
    auto clamp = [](double v) { return int32_t(std::max(-32767.0, std::min(32767.0, std::round(v)))); };
    out[size_t(k)] = HldIq{clamp(spectrum[size_t(k)].real() * scale), clamp(spectrum[size_t(k)].imag() * scale)};
  }
  return out;
}
