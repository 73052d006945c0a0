// ============================================================================
// hld_pa_model.cpp : power amplifier and observation receiver models
// ============================================================================

#include "hld_pa_model.h"

#include <cmath>
#include <random>

// ============================================================================
// Signal helpers
// ============================================================================
void hld_fft(std::vector<HldCx>* data, bool inverse) {
  std::vector<HldCx>& a = *data;
  const size_t n = a.size();
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(a[i], a[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    double angle = 2.0 * M_PI / (double)len * (inverse ? 1.0 : -1.0);
    HldCx step(std::cos(angle), std::sin(angle));
    for (size_t i = 0; i < n; i += len) {
      HldCx w(1.0, 0.0);
      for (size_t k = 0; k < len / 2; k++) {
        HldCx even = a[i + k];
        HldCx odd = a[i + k + len / 2] * w;
        a[i + k] = even + odd;
        a[i + k + len / 2] = even - odd;
        w *= step;
      }
    }
  }
  if (inverse)
    for (HldCx& v : a) v /= (double)n;
}

std::vector<HldCx> hld_band_noise(int length, double band, double rms, uint32_t seed) {
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);
  std::vector<HldCx> spectrum(length, HldCx(0.0, 0.0));
  int edge = (int)(band * length);
  for (int k = -edge; k <= edge; k++) spectrum[(k + length) % length] = std::polar(1.0, phase(rng));
  hld_fft(&spectrum, true);
  double power = 0.0;
  for (const HldCx& v : spectrum) power += std::norm(v);
  double scale = rms / std::sqrt(power / length);
  for (HldCx& v : spectrum) v *= scale;
  return spectrum;
}

void hld_crest_limit(std::vector<HldCx>* signal, double band, double papr_db, int rounds) {
  std::vector<HldCx>& x = *signal;
  const int length = (int)x.size();
  auto rms = [&]() {
    double power = 0.0;
    for (const HldCx& v : x) power += std::norm(v);
    return std::sqrt(power / length);
  };
  const double level = rms();
  const int edge = (int)(band * length);
  for (int round = 0; round < rounds; round++) {
    double limit = rms() * std::pow(10.0, papr_db / 20.0);
    for (HldCx& v : x)
      if (std::abs(v) > limit) v *= limit / std::abs(v);
    hld_fft(&x, false);
    for (int k = edge + 1; k < length - edge; k++) x[k] = 0.0;
    hld_fft(&x, true);
  }
  double scale = level / rms();
  for (HldCx& v : x) v *= scale;
}

double hld_aclr_db(const std::vector<HldCx>& signal, double main_edge, double adjacent_low, double adjacent_high) {
  const int size = 4096;
  std::vector<double> psd(size, 0.0);
  std::vector<double> window(size);
  for (int k = 0; k < size; k++) window[k] = 0.5 - 0.5 * std::cos(2.0 * M_PI * k / size);

  // Welch average, half overlap
  int segments = 0;
  for (size_t start = 0; start + size <= signal.size(); start += size / 2) {
    std::vector<HldCx> block(size);
    for (int k = 0; k < size; k++) block[k] = signal[start + k] * window[k];
    hld_fft(&block, false);
    for (int k = 0; k < size; k++) psd[k] += std::norm(block[k]);
    segments++;
  }
  double main = 0.0, upper = 0.0, lower = 0.0;
  for (int k = 0; k < size; k++) {
    double f = (k < size / 2 ? k : k - size) / (double)size;
    if (std::fabs(f) <= main_edge) main += psd[k];
    if (f >= adjacent_low && f <= adjacent_high) upper += psd[k];
    if (f <= -adjacent_low && f >= -adjacent_high) lower += psd[k];
  }
  if (segments == 0 || main <= 0.0) return 0.0;
  return 10.0 * std::log10(std::max(upper, lower) / main);
}

// ============================================================================
// PA
// ============================================================================
namespace {

// Drive of the hard operating point, per path
const double kHardDrive[4] = {2.6, 2.6, 2.6, 2.6};

}  // namespace

HldPaParams hld_pa_params(int path, int point) {
  HldPaParams params;
  for (auto& row : params.coef)
    for (HldCx& c : row) c = 0.0;
  for (HldCx& c : params.lag) c = 0.0;

  // Base amplifier, compressive with AM/PM, then per-path variation
  const HldCx base[7][3] = {
      {{1.0, 0.0}, {0.06, -0.03}, {-0.02, 0.01}},
      {{0.04, 0.02}, {-0.01, 0.01}, {0.005, 0.0}},
      {{-0.25, 0.08}, {0.03, -0.02}, {-0.01, 0.005}},
      {{0.05, -0.03}, {-0.01, 0.0}, {0.0, 0.004}},
      {{0.12, -0.05}, {-0.015, 0.01}, {0.005, 0.0}},
      {{-0.03, 0.01}, {0.005, 0.0}, {0.0, 0.0}},
      {{-0.05, 0.02}, {0.004, -0.002}, {0.0, 0.0}},
  };
  double stretch = 1.0 + 0.12 * path;
  double turn = 0.15 * path;
  for (int k = 0; k < 7; k++)
    for (int m = 0; m < 3; m++) {
      HldCx c = base[k][m];
      if (k > 0) c *= stretch * std::polar(1.0, turn * (k % 3));
      if (k == 0 && m > 0) c *= std::polar(1.0, turn);
      params.coef[k][m] = c;
    }
  params.lag[2] = HldCx(0.02, -0.01) * stretch;
  params.lag[4] = HldCx(-0.01, 0.005) * stretch;
  params.loop_delay = 30.0 + 0.37 + 0.11 * path;
  params.loop_gain = std::polar(0.85 + 0.03 * path, 0.4 + 0.7 * path);
  if (point == kHldPaHard) params.drive = kHardDrive[path & 3];
  return params;
}

HldPaPath::HldPaPath(const HldPaParams& params) : params_(params) {
  // Causal windowed sinc, 32 taps centred on 16
  whole_ = (int)std::floor(params_.loop_delay) - 16;
  double frac = params_.loop_delay - std::floor(params_.loop_delay);
  taps_.resize(32);
  double sum = 0.0;
  for (int k = 0; k < 32; k++) {
    double x = k - 16 - frac;
    double sinc = std::fabs(x) < 1e-12 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
    double w = 0.42 + 0.5 * std::cos(M_PI * x / 17.0) + 0.08 * std::cos(2.0 * M_PI * x / 17.0);
    taps_[k] = sinc * w;
    sum += taps_[k];
  }
  for (double& t : taps_) t /= sum;
  reset();
}

void HldPaPath::reset() {
  for (HldCx& h : history_) h = 0.0;
  line_.assign(32 + (whole_ > 0 ? whole_ : 0) + 1, HldCx(0.0, 0.0));
  line_pos_ = 0;
  delayed_[0] = delayed_[1] = 0.0;
}

HldCx HldPaPath::amplify(const HldCx& x) {
  history_[2] = history_[1];
  history_[1] = history_[0];
  history_[0] = x * params_.drive;
  HldCx y = 0.0;
  for (int m = 0; m < 3; m++) {
    double mag = std::abs(history_[m]);
    double power = 1.0;
    for (int k = 0; k < 7; k++) {
      y += params_.coef[k][m] * history_[m] * power;
      power *= mag;
    }
  }
  double lag_mag = std::abs(history_[1]);
  double power = 1.0;
  for (int k = 0; k < 7; k++) {
    y += params_.lag[k] * history_[0] * power;
    power *= lag_mag;
  }
  return y / params_.drive;
}

HldCx HldPaPath::push_delay(const HldCx& value) {
  const size_t size = line_.size();
  line_[line_pos_] = value;
  HldCx out = 0.0;
  for (int k = 0; k < 32; k++) {
    size_t age = (size_t)(whole_ + k);
    out += taps_[k] * line_[(line_pos_ + size - age) % size];
  }
  line_pos_ = (line_pos_ + 1) % size;
  return out * params_.loop_gain;
}

void HldPaPath::clock(bool valid, const HldIq& dac0, const HldIq& dac1) {
  const HldIq* beat[2] = {&dac0, &dac1};
  for (int lane = 0; lane < 2; lane++) {
    HldCx x = valid ? HldCx(beat[lane]->i / 32768.0, beat[lane]->q / 32768.0) : HldCx(0.0, 0.0);
    delayed_[lane] = push_delay(amplify(x));
  }
}

std::vector<HldCx> HldPaPath::run(const std::vector<HldCx>& x) const {
  HldPaPath copy(params_);
  std::vector<HldCx> y(x.size());
  for (size_t n = 0; n < x.size(); n++) y[n] = copy.amplify(x[n]);
  return y;
}

std::vector<HldCx> HldPaPath::delay_block(const std::vector<HldCx>& pa_out) const {
  HldPaPath copy(params_);
  std::vector<HldCx> y(pa_out.size());
  for (size_t n = 0; n < pa_out.size(); n++) y[n] = copy.push_delay(pa_out[n]);
  return y;
}

// ============================================================================
// Observation receiver
// ============================================================================
HldObsReceiver::HldObsReceiver() { reset(); }

void HldObsReceiver::reset() {
  sel_ = 0;
  previous_ = 0;
  since_switch_ = 1e9;
  clock_ = 0;
  saturated_ = 0;
}

int32_t HldObsReceiver::adc(double value, uint64_t* saturated) {
  double code = std::floor(value * 32768.0 + 0.5);
  if (code > 32767.0 || code < -32768.0) (*saturated)++;
  if (code > 32767.0) return 32767;
  if (code < -32768.0) return -32768;
  return (int32_t)code;
}

void HldObsReceiver::clock(uint32_t path_sel, const HldPaPath* const paths[4], bool* valid, HldIq* obs0,
                           HldIq* obs1) {
  if ((path_sel & 3) != sel_) {
    previous_ = sel_;
    sel_ = path_sel & 3;
    since_switch_ = 0.0;
  }
  HldIq* out[2] = {obs0, obs1};
  HldCx rotate = std::polar(feedback, mixer_phase);
  for (int lane = 0; lane < 2; lane++) {
    HldCx now = paths[sel_] ? paths[sel_]->delayed(lane) : HldCx(0.0, 0.0);
    HldCx old = paths[previous_] ? paths[previous_]->delayed(lane) : HldCx(0.0, 0.0);
    // Switch transient: the old path leaks out and a ringing offset decays
    double w = since_switch_ >= 1e8 ? 1.0 : 1.0 - std::exp(-since_switch_ / (settle_samples / 5.0));
    HldCx ring = since_switch_ >= 1e8 ? HldCx(0.0, 0.0)
                                      : std::polar(0.5 * (1.0 - w), 0.3 * since_switch_);
    HldCx sample = (w * now + (1.0 - w) * old + ring) * rotate;
    out[lane]->i = adc(sample.real(), &saturated_);
    out[lane]->q = adc(sample.imag(), &saturated_);
    since_switch_ += 1.0;
  }
  *valid = !(gap_period > 0 && clock_ % (uint64_t)gap_period == (uint64_t)gap_period - 1);
  clock_++;
}
