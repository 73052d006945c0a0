// ============================================================================
// hld_engine_model.cpp : fixed-point model of the adaptation engine
// ============================================================================

#include "hld_engine_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <string>

using i128 = __int128;

namespace {

const int64_t kCordicKinv = 39797;

int64_t sat_range(int64_t value, int64_t low, int64_t high) { return value < low ? low : (value > high ? high : value); }

i128 shift_wide(i128 value, int shift) {
  if (shift >= 0) return shift >= 127 ? (value < 0 ? -1 : 0) : (value >> shift);
  return value * ((i128)1 << -shift);
}

i128 abs_wide(i128 value) { return value < 0 ? -value : value; }

bool in_signed(i128 value, int bits) {
  i128 limit = (i128)1 << (bits - 1);
  return value >= -limit && value < limit;
}

struct Tables {
  int32_t r[kHldLutDepth][8];
  int32_t fd[32][8];
  int32_t lt[64];
  Tables() {
    for (int i = 0; i < kHldLutDepth; i++)
      for (int p = 0; p < 8; p++) r[i][p] = (int32_t)std::llround(32768.0 * std::pow((i + 0.5) / 64.0, p));

    for (int f = 0; f < 32; f++) {
      double h[8], sum = 0.0;
      for (int k = 0; k < 8; k++) {
        double x = k - 3 - f / 32.0;
        double sinc = x == 0.0 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
        h[k] = sinc * (0.54 + 0.46 * std::cos(M_PI * x / 4.0));
        sum += h[k];
      }
      for (int k = 0; k < 8; k++) fd[f][k] = (int32_t)std::llround(32768.0 * h[k] / sum);
    }

    for (int j = 0; j < 64; j++) lt[j] = (int32_t)std::llround(256.0 * std::log2(1.0 + j / 64.0));
  }
};

const Tables& tables() {
  static const Tables instance;
  return instance;
}

}  // namespace

bool hld_eng_outcome_is_fault(int outcome) {
  return outcome >= kHldOutRolledBack && outcome <= kHldOutOverrun;
}

// ============================================================================
// Tables and small functions
// ============================================================================
int32_t hld_eng_r(int bin, int power) { return tables().r[bin & 63][power & 7]; }

int32_t hld_eng_fd(int frac, int tap) { return tables().fd[frac & 31][tap & 7]; }

int32_t hld_eng_log(uint64_t value) {
  if (value == 0) return 0;
  int k = 63 - __builtin_clzll(value);
  uint64_t j = k >= 6 ? (value >> (k - 6)) & 63 : (value << (6 - k)) & 63;
  return 256 * k + tables().lt[j];
}

int32_t hld_eng_nmse(uint64_t error_energy, uint64_t signal_energy) {
  int64_t diff = (int64_t)hld_eng_log(error_energy) - hld_eng_log(signal_energy);
  return (int32_t)((diff * 771) >> 8);
}

uint32_t hld_eng_index(const HldIq& sample) {
  uint64_t mag = (uint64_t)((int64_t)sample.i * sample.i + (int64_t)sample.q * sample.q);
  uint32_t root = hld_isqrt(mag >> 18);
  return root > 63 ? 63 : root;
}

void hld_eng_cordic(int64_t x, int64_t y, int64_t start_u, int64_t* u_out, int64_t* v_out, int64_t* x_final) {
  int64_t u = start_u, v = 0;
  bool neg = x < 0;
  if (neg) {
    x = -x;
    y = -y;
  }
  for (int k = 0; k < 16; k++) {
    int64_t x0 = x, y0 = y, u0 = u, v0 = v;
    if (y0 >= 0) {
      x = x0 + (y0 >> k);
      y = y0 - (x0 >> k);
      u = u0 - (v0 >> k);
      v = v0 + (u0 >> k);
    } else {
      x = x0 - (y0 >> k);
      y = y0 + (x0 >> k);
      u = u0 + (v0 >> k);
      v = v0 - (u0 >> k);
    }
  }
  if (neg) {
    u = -u;
    v = -v;
  }
  *u_out = u;
  *v_out = v;
  if (x_final) *x_final = x;
}

// ============================================================================
// Alignment, gain, error and NMSE
// ============================================================================
uint32_t hld_eng_delay_word(const HldEngHeldDelay& held) {
  return ((uint32_t)held.delay & 0x7FFu) | (held.held ? 1u << 16 : 0u);
}

HldEngAlign hld_eng_align(const std::vector<HldIq>& u, const std::vector<HldIq>& y, uint32_t corr_min,
                          uint32_t gain_ref, bool latch, HldEngHeldDelay* held) {
  HldEngAlign out;

  // Lag search
  for (int lag = 0; lag < kHldEngCorrLags; lag++) {
    int64_t c_re = 0, c_im = 0;
    for (int n = 0; n < kHldEngCorrLen; n++) {
      const HldIq& a = u[n];
      const HldIq& b = y[n + lag];
      c_re += (int64_t)a.i * b.i + (int64_t)a.q * b.q;
      c_im += (int64_t)a.q * b.i - (int64_t)a.i * b.q;
    }
    int64_t re = c_re >> 16, im = c_im >> 16;
    out.cm[lag] = re * re + im * im;
  }
  int best = 0;
  for (int lag = 1; lag < kHldEngCorrLags; lag++)
    if (out.cm[lag] > out.cm[best]) best = lag;
  out.lag = best;

  int64_t eu = 0, ey = 0;
  for (int n = 0; n < kHldEngCorrLen; n++) {
    eu += (int64_t)u[n].i * u[n].i + (int64_t)u[n].q * u[n].q;
    ey += (int64_t)y[n + 32].i * y[n + 32].i + (int64_t)y[n + 32].q * y[n + 32].q;
  }
  out.eu = eu >> 16;
  out.ey = ey >> 16;
  if (best < 4 || best > 60 ||
      (i128)out.cm[best] * ((i128)1 << 32) < (i128)corr_min * corr_min * out.eu * out.ey) {
    out.outcome = kHldOutAlignment;
    return out;
  }

  // Fractional delay
  int64_t a = out.cm[best - 1], m = out.cm[best], b = out.cm[best + 1];
  i128 den = 2 * ((i128)2 * m - a - b);
  int f32 = 0;
  if (den != 0) {
    i128 diff = (i128)b - a;
    i128 q = (64 * abs_wide(diff) + den) / (2 * den);
    int mag = (int)(q > 16 ? 16 : q);
    f32 = diff > 0 ? mag : (diff < 0 ? -mag : 0);
  }
  out.estimate = 32 * best + f32;
  out.delay = out.estimate;

  // Held delay: kept while the peak stays within one sample of the held lag
  if (held) {
    bool inside = held->held && std::abs(best - ((held->delay + 16) >> 5)) <= 1;
    if (inside) {
      out.delay = held->delay;
    } else {
      held->held = true;
      held->delay = out.estimate;
      out.acquired = true;
    }
  }
  out.li = out.delay >> 5;
  out.frac = out.delay & 31;

  // Aligned observation
  out.ya.resize(kHldEngAlignLen);
  for (int n = 0; n < kHldEngAlignLen; n++) {
    int64_t acc_i = 0, acc_q = 0;
    for (int k = 0; k < 8; k++) {
      const HldIq& s = y[n + out.li - 3 + k];
      acc_i += (int64_t)hld_eng_fd(out.frac, k) * s.i;
      acc_q += (int64_t)hld_eng_fd(out.frac, k) * s.q;
    }
    out.ya[n].i = hld_sat16((acc_i + (1 << 14)) >> 15);
    out.ya[n].q = hld_sat16((acc_q + (1 << 14)) >> 15);
  }

  // Gain
  int64_t cg_re = 0, cg_im = 0;
  uint64_t eya = 0;
  for (int n = 0; n < kHldEngAlignLen; n++) {
    const HldIq& p = u[n];
    const HldIq& q = out.ya[n];
    cg_re += (int64_t)p.i * q.i + (int64_t)p.q * q.q;
    cg_im += (int64_t)p.q * q.i - (int64_t)p.i * q.q;
    eya += (uint64_t)((int64_t)q.i * q.i + (int64_t)q.q * q.q);
  }
  int s = 0;
  while (!(in_signed(cg_re >> s, 18) && in_signed(cg_im >> s, 18))) s++;
  out.shift = s;
  int64_t x = cg_re >> s, yy = cg_im >> s;

  uint32_t g = gain_ref & 0xFFFF;
  int64_t gu = 0, gv = 0, xm = 0;
  if (latch && g == 0) {
    hld_eng_cordic(x, yy, 0, &gu, &gv, &xm);
    if (eya == 0) {
      g = 65535;
    } else {
      i128 num = (i128)xm * kCordicKinv * ((i128)1 << s) * ((i128)1 << 15);
      i128 den_g = (i128)eya << 16;
      i128 value = num / den_g;
      g = (uint32_t)(value > 65535 ? 65535 : value);
    }
    out.latched = true;
  }
  out.gain_ref = g;
  hld_eng_cordic(x, yy, ((int64_t)g * kCordicKinv + (1 << 15)) >> 16, &gu, &gv, &xm);
  out.gain_re = gu;
  out.gain_im = gv;

  // Error and NMSE
  out.error.resize(kHldEngAlignLen);
  uint64_t ee = 0, eu2 = 0;
  for (int n = 0; n < kHldEngAlignLen; n++) {
    const HldIq& q = out.ya[n];
    int64_t re = ((gu * q.i - gv * q.q + (1 << 14)) >> 15) - u[n].i;
    int64_t im = ((gu * q.q + gv * q.i + (1 << 14)) >> 15) - u[n].q;
    out.error[n] = HldIq{(int32_t)re, (int32_t)im};
    ee += (uint64_t)(re * re + im * im);
    eu2 += (uint64_t)((int64_t)u[n].i * u[n].i + (int64_t)u[n].q * u[n].q);
  }
  out.ee = ee;
  out.eu2 = eu2;
  out.nmse = hld_eng_nmse(ee, eu2);
  return out;
}

// ============================================================================
// Normal equations
// ============================================================================
HldEngEntry hld_eng_bfp(int64_t re, int64_t im) {
  HldEngEntry entry;
  int s = 0;
  while (!(in_signed(re >> s, 32) && in_signed(im >> s, 32))) s++;
  entry.re = re >> s;
  entry.im = im >> s;
  entry.exp = s;
  return entry;
}

const HldEngEntry& HldEngNormal::at(int i, int j) const {
  // row i of the upper triangle starts after i rows of decreasing length
  int row = i * count - i * (i - 1) / 2;
  return a[row + (j - i)];
}

int hld_eng_highest_bin(const std::vector<HldIq>& u) {
  int highest = 0;
  for (int n = 0; n < kHldEngAlignLen; n++) highest = std::max(highest, (int)hld_eng_index(u[n]));
  return highest;
}

int hld_eng_fill_bin(int highest_bin) { return std::min(63, highest_bin + (highest_bin >> 2)); }

HldEngNormal hld_eng_accumulate(const std::vector<HldIq>& u, const std::vector<HldIq>& error,
                                const HldEngBasis& basis, const HldEngCoef* applied, int applied_bin,
                                uint32_t mu) {
  const int count = basis.count;
  HldEngNormal out;
  out.count = count;
  out.highest_bin = hld_eng_highest_bin(u);

  std::vector<int> idx(kHldEngAlignLen);
  for (int n = 0; n < kHldEngAlignLen; n++) idx[n] = (int)hld_eng_index(u[n]);

  std::vector<int64_t> a_re(count * count, 0), a_im(count * count, 0), b_re(count, 0), b_im(count, 0);
  std::vector<int64_t> phi_re(count), phi_im(count);

  for (int n = 3; n < kHldEngAlignLen; n++) {
    int64_t xa_re = 0, xa_im = 0;
    for (int j = 0; j < count; j++) {
      int t = basis.term[j];
      const HldIq& s = u[n - basis.sig_delay[t]];
      int bin = idx[n - basis.env_delay[t]];
      int64_t r = hld_eng_r(bin, basis.power[j]);
      phi_re[j] = ((int64_t)s.i * r + (1 << 14)) >> 15;
      phi_im[j] = ((int64_t)s.q * r + (1 << 14)) >> 15;
      int64_t rf = hld_eng_r(std::min(bin, applied_bin), basis.power[j]);
      int64_t pf_re = ((int64_t)s.i * rf + (1 << 14)) >> 15;
      int64_t pf_im = ((int64_t)s.q * rf + (1 << 14)) >> 15;
      xa_re += (int64_t)applied[j].re * pf_re - (int64_t)applied[j].im * pf_im;
      xa_im += (int64_t)applied[j].re * pf_im + (int64_t)applied[j].im * pf_re;
    }
    xa_re = (xa_re + (1 << 15)) >> 16;
    xa_im = (xa_im + (1 << 15)) >> 16;
    int64_t z_re = sat_range(xa_re - (((int64_t)mu * error[n].i + (1 << 14)) >> 15), -262144, 262143);
    int64_t z_im = sat_range(xa_im - (((int64_t)mu * error[n].q + (1 << 14)) >> 15), -262144, 262143);

    for (int i = 0; i < count; i++) {
      for (int j = i; j < count; j++) {
        a_re[i * count + j] += phi_re[i] * phi_re[j] + phi_im[i] * phi_im[j];
        a_im[i * count + j] += phi_re[i] * phi_im[j] - phi_im[i] * phi_re[j];
      }
      b_re[i] += phi_re[i] * z_re + phi_im[i] * z_im;
      b_im[i] += phi_re[i] * z_im - phi_im[i] * z_re;
    }
  }

  for (int i = 0; i < count; i++)
    for (int j = i; j < count; j++) out.a.push_back(hld_eng_bfp(a_re[i * count + j], a_im[i * count + j]));
  for (int i = 0; i < count; i++) out.b.push_back(hld_eng_bfp(b_re[i], b_im[i]));
  return out;
}

// ============================================================================
// Solver
// ============================================================================
namespace {

struct Cx {
  i128 re = 0;
  i128 im = 0;
};

// a * conj(b), every real product shifted right by 30 on its own and the
// conjugate taken by negating the shifted term
Cx mul_conj(const Cx& a, const Cx& b) {
  return Cx{((a.re * b.re) >> 30) + ((a.im * b.im) >> 30), ((a.im * b.re) >> 30) - ((a.re * b.im) >> 30)};
}

// a * b, every real product shifted right by 30 on its own
Cx mul(const Cx& a, const Cx& b) {
  return Cx{((a.re * b.re) >> 30) - ((a.im * b.im) >> 30), ((a.re * b.im) >> 30) + ((a.im * b.re) >> 30)};
}

uint64_t isqrt_wide(unsigned __int128 value) {
  uint64_t root = (uint64_t)std::sqrt((long double)value);
  while ((unsigned __int128)root * root > value) root--;
  while ((unsigned __int128)(root + 1) * (root + 1) <= value) root++;
  return root;
}

}  // namespace

HldEngSolve hld_eng_solve(const HldEngNormal& normal, uint32_t lambda, const HldEngCoef* applied) {
  HldEngSolve out;
  const int count = normal.count;
  if (count <= 0) {
    out.fault = true;
    return out;
  }

  // Exact entries
  auto exact = [](const HldEngEntry& e) { return Cx{(i128)e.re << e.exp, (i128)e.im << e.exp}; };

  // Equilibration
  out.diag_exp.assign(count, 0);
  for (int i = 0; i < count; i++) {
    i128 d = exact(normal.at(i, i)).re;
    if (d <= 0) {
      out.fault = true;
      return out;
    }
    int e = -40;
    while (shift_wide(d, 2 * e) >= ((i128)1 << 30)) e++;
    out.diag_exp[i] = e;
  }
  int eb = 0;
  for (;; eb++) {
    bool fits = true;
    for (int i = 0; i < count && fits; i++) {
      Cx b = exact(normal.b[i]);
      i128 br = abs_wide(shift_wide(b.re, out.diag_exp[i])) >> eb;
      i128 bi = abs_wide(shift_wide(b.im, out.diag_exp[i])) >> eb;
      fits = br < ((i128)1 << 30) && bi < ((i128)1 << 30);
    }
    if (fits) break;
  }
  out.b_exp = eb;

  std::vector<Cx> at(count * count), bt(count);
  for (int i = 0; i < count; i++) {
    for (int j = i; j < count; j++) {
      Cx v = exact(normal.at(i, j));
      int k = out.diag_exp[i] + out.diag_exp[j];
      at[i * count + j] = Cx{shift_wide(v.re, k), shift_wide(v.im, k)};
    }
    at[i * count + i].re += (i128)lambda << 14;
    Cx b = exact(normal.b[i]);
    bt[i] = Cx{shift_wide(b.re, out.diag_exp[i]) >> eb, shift_wide(b.im, out.diag_exp[i]) >> eb};
    if (applied) {
      int k = eb + 2 - out.diag_exp[i];
      bt[i].re += shift_wide((i128)lambda * applied[i].re, k);
      bt[i].im += shift_wide((i128)lambda * applied[i].im, k);
    }
  }

  // Cholesky
  std::vector<Cx> l(count * count);
  std::vector<i128> inv(count);
  for (int j = 0; j < count; j++) {
    i128 d = at[j * count + j].re;
    for (int k = 0; k < j; k++) {
      const Cx& v = l[j * count + k];
      d -= ((v.re * v.re) >> 30) + ((v.im * v.im) >> 30);
    }
    if (d <= 0) {
      out.fault = true;
      return out;
    }
    uint64_t root = isqrt_wide((unsigned __int128)d << 30);
    if (root == 0) {
      out.fault = true;
      return out;
    }
    l[j * count + j] = Cx{(i128)root, 0};
    inv[j] = ((i128)1 << 60) / (i128)root;
    for (int i = j + 1; i < count; i++) {
      const Cx& upper = at[j * count + i];
      Cx acc{upper.re, -upper.im};
      for (int k = 0; k < j; k++) {
        Cx p = mul_conj(l[i * count + k], l[j * count + k]);
        acc.re -= p.re;
        acc.im -= p.im;
      }
      l[i * count + j] = Cx{(acc.re * inv[j]) >> 30, (acc.im * inv[j]) >> 30};
    }
  }

  // Substitution
  const i128 limit = (i128)1 << 38;
  auto too_big = [&](const Cx& v) { return abs_wide(v.re) >= limit || abs_wide(v.im) >= limit; };
  std::vector<Cx> w(count), x(count);
  for (int i = 0; i < count; i++) {
    Cx acc = bt[i];
    for (int k = 0; k < i; k++) {
      Cx p = mul(l[i * count + k], w[k]);
      acc.re -= p.re;
      acc.im -= p.im;
    }
    w[i] = Cx{(acc.re * inv[i]) >> 30, (acc.im * inv[i]) >> 30};
    if (too_big(w[i])) {
      out.fault = true;
      return out;
    }
  }
  for (int i = count - 1; i >= 0; i--) {
    Cx acc = w[i];
    for (int k = i + 1; k < count; k++) {
      Cx p = mul_conj(x[k], l[k * count + i]);
      acc.re -= p.re;
      acc.im -= p.im;
    }
    x[i] = Cx{(acc.re * inv[i]) >> 30, (acc.im * inv[i]) >> 30};
    if (too_big(x[i])) {
      out.fault = true;
      return out;
    }
  }

  // Rescale
  out.cn.resize(count);
  for (int i = 0; i < count; i++) {
    int r = eb - out.diag_exp[i] - 14;
    i128 re, im;
    if (r >= 0) {
      if (r > 60) {
        re = x[i].re == 0 ? 0 : ((i128)1 << 100);
        im = x[i].im == 0 ? 0 : ((i128)1 << 100);
      } else {
        re = x[i].re << r;
        im = x[i].im << r;
      }
    } else {
      re = shift_wide(x[i].re + ((i128)1 << (-r - 1)), -r);
      im = shift_wide(x[i].im + ((i128)1 << (-r - 1)), -r);
    }
    if (!in_signed(re, 24) || !in_signed(im, 24)) {
      out.fault = true;
      return out;
    }
    out.cn[i] = HldEngCoef{(int32_t)re, (int32_t)im};
  }
  return out;
}

// ============================================================================
// Conversion
// ============================================================================
bool hld_eng_convert(const HldEngCoef* cn, const HldEngBasis& basis, const uint32_t* term_cfg, int fill_bin,
                     HldEngTables* out) {
  *out = HldEngTables();
  bool ok = true;
  for (int t = 0; t < kHldDpdTerms; t++) {
    bool used = false;
    for (int j = 0; j < basis.count; j++) used |= basis.term[j] == t;
    out->term_cfg[t] = (term_cfg[t] & 0x1E) | (used ? 1u : 0u);
    for (int i = 0; i < kHldLutDepth; i++) {
      int bin = std::min(i, fill_bin);
      int64_t re = 0, im = 0;
      for (int j = 0; j < basis.count; j++) {
        if (basis.term[j] != t) continue;
        int64_t r = hld_eng_r(bin, basis.power[j]);
        re += (int64_t)cn[j].re * r;
        im += (int64_t)cn[j].im * r;
      }
      re = (re + (1 << 14)) >> 15;
      im = (im + (1 << 14)) >> 15;
      if (i <= fill_bin && (re < -131072 || re > 131071 || im < -131072 || im > 131071)) ok = false;
      out->lut_re[t][i] = (int32_t)re;
      out->lut_im[t][i] = (int32_t)im;
    }
  }
  return ok;
}

// ============================================================================
// Engine model
// ============================================================================
HldEngineModel::HldEngineModel(HldTxPathModel* paths[kHldEngPaths]) {
  for (int p = 0; p < kHldEngPaths; p++) paths_[p] = paths[p];
  rst();
}

void HldEngineModel::rst() {
  engine_reset_ = false;
  restart_due_ = false;
  slot_len_ = 180000;
  settle_ = 256;
  obs_offset_ = 64;
  num_basis_ = 0;
  mu_ = 0x8000;
  lambda_ = 0;
  fault_limit_ = 4;
  nmse_margin_ = 0x300;
  nmse_ceiling_ = 0xF600;
  obs_power_min_ = 0x100;
  sat_limit_ = 8;
  corr_min_ = 0x4000;
  tx_power_min_ = 0x40;
  for (uint32_t& v : basis_cfg_) v = 0;
  for (uint32_t& v : term_cfg_) v = 0;
  for (int p = 0; p < kHldEngPaths; p++) {
    mode_req_[p] = 0;
    period_[p] = 4;
    deadline_[p] = 4;
    phase_[p] = (uint32_t)p;
    gain_ref_[p] = 0x8000;
    for (HldEngCoef& c : store_[p]) c = HldEngCoef();
    outcome_[p] = 0;
    fault_count_[p] = 0;
    miss_count_[p] = 0;
    min_slack_[p] = 127;
    last_nmse_[p] = 0;
    capture_index_[p] = 0;
    complete_count_[p] = 0;
    mode_[p] = 0;
  }
  for (int p = 0; p < kHldEngPaths; p++) {
    kept_good_[p].assign(kHldEngMaxBasis, HldEngCoef());
    health_[p] = Health();
    cut_open_[p] = false;
  }
  take_release_rule();
  for (HldEngEntry& e : ne_window_) e = HldEngEntry();
  for (HldEngCoef& c : cn_window_) c = HldEngCoef();
  solve_open_ = false;
  last_solve_path_ = 0;
  last_capture_bin_ = 0;
  obs_sel_ = 0;
  pending_.clear();
  jobs_.clear();
  last_capture_ = CaptureData();
  irq_events_ = 0;
  error_.clear();
  clear_runtime();
  for (int p = 0; p < kHldEngPaths; p++) {
    hand_over_[p] = -1;
    if (!paths_[p]) continue;
    paths_[p]->set_engine_owned(false);
    set_hold(p, false);
    paths_[p]->set_mode_status(0, 0);
  }
  boundary(0);
}

void HldEngineModel::clear_runtime() {
  slot_len_active_ = slot_len_taken();
  slot_ = 0;
  slot_clock_ = 0;
  solve_path_ = -1;
  released_ = false;
  capture_path_ = -1;
  capture_start_clock_ = -1;
  obs_sel_ = 0;
  last_solve_path_ = 0;
  last_capture_bin_ = 0;
  for (int p = 0; p < kHldEngPaths; p++) {
    // A held request goes to the path in the second clock of the engine reset
    release_hold(p, (int64_t)clock_ + 1);
    job_[p] = Job();
    arm_next_[p] = false;
    busy_at_release_[p] = false;
    busy_at_mode_[p] = false;
    armed_at_mode_[p] = false;
    mode_due_[p] = -1;
    if (paths_[p]) paths_[p]->set_engine_owned(mode_[p] == 2);
    keep_good_window(p);
    health_[p] = Health();
    good_moving_[p] = false;
    start_moving_[p] = false;
    gain_latch_clock_[p] = -1;
    outcome_[p] = 0;
    min_slack_[p] = 127;
    last_nmse_[p] = 0;
    capture_index_[p] = 0;
    held_[p] = HldEngHeldDelay();
    held_read_clock_[p] = -1;
    held_write_clock_[p] = -1;
    if (mode_[p] != 0) {
      mode_[p] = 0;
      if (paths_[p]) {
        paths_[p]->set_engine_owned(false);
        paths_[p]->set_mode_status(mode_req_[p], 0);
      }
    }
  }
  capture_ = Capture();
}

// A change decided in clock 0 is dropped when the engine reset starts in clock 1, and the writes of that
// clock are judged by the mode in force
void HldEngineModel::set_engine_reset(bool held) {
  if (held) {
    obs_sel_ = 0;
    for (int p = 0; p < kHldEngPaths; p++) {
      if (mode_due_[p] < 0) continue;
      mode_due_[p] = -1;
      if (paths_[p]) paths_[p]->set_engine_owned(mode_[p] == 2);
    }
  }
  engine_reset_ = held;
}

// Mode that judges a software write to the bank, the store or SWAP_REQ in the current clock
int HldEngineModel::owner_mode(int path) const {
  if (slot_clock_ == kModeClock && mode_due_[path] >= 0 && !engine_reset_) return mode_due_[path];
  return mode_[path];
}

HldEngBasis HldEngineModel::make_basis() const {
  HldEngBasis basis;
  basis.count = basis_count();
  for (int j = 0; j < kHldEngMaxBasis; j++) {
    basis.term[j] = (int)(basis_cfg_[j] & 7);
    basis.power[j] = (int)((basis_cfg_[j] >> 3) & 7);
  }
  for (int t = 0; t < kHldDpdTerms; t++) {
    basis.sig_delay[t] = (int)((term_cfg_[t] >> 1) & 3);
    basis.env_delay[t] = (int)((term_cfg_[t] >> 3) & 3);
  }
  return basis;
}

int HldEngineModel::basis_count() const { return (int)std::min<uint32_t>(num_basis_, kHldEngMaxBasis); }

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
uint32_t HldEngineModel::eng_status() const {
  uint32_t value = 0;
  value |= (uint32_t)(capture_.path & 3);
  if (capture_.active) value |= 1u << 2;
  int solving = -1;
  for (int p = 0; p < kHldEngPaths; p++)
    if (job_[p].state == kSolve) solving = p;
  if (solving >= 0) value |= ((uint32_t)solving << 3) | (1u << 5);
  value |= (uint32_t)(last_solve_path_ & 3) << 6;
  value |= (uint32_t)(last_capture_bin_ & 63) << 8;
  return value;
}

bool HldEngineModel::reg_read(uint32_t addr, uint32_t* data) const {
  addr &= 0xFFFC;
  uint32_t value = 0;

  if (addr >= 0x8000) {
    if (addr < 0x8000 + 16 * kHldEngNeEntries) {
      const HldEngEntry& e = ne_window_[(addr - 0x8000) / 16];
      switch (addr & 0xC) {
        case 0x0: value = (uint32_t)e.re; break;
        case 0x4: value = (uint32_t)e.im; break;
        case 0x8: value = (uint32_t)e.exp; break;
        default: return false;
      }
    } else if (addr >= 0xA400 && addr < 0xA400 + 8 * kHldEngMaxBasis) {
      const HldEngCoef& c = cn_window_[(addr - 0xA400) / 8];
      value = (uint32_t)((addr & 4) ? c.im : c.re);
    } else if (addr >= 0xA800 && addr < 0xAC00) {
      int p = (int)((addr - 0xA800) >> 8);
      int j = (int)((addr & 0xFF) >> 3);
      const Health& h = health_[p];
      HldEngCoef c = h.have_good ? h.good[j] : kept_good_[p][j];
      value = (uint32_t)((addr & 4) ? c.im : c.re);
    } else {
      return false;
    }
    if (data) *data = value;
    return true;
  }

  if (addr >= 0x0400 && addr < 0x0800) {
    const HldEngCoef& c = store_[(addr - 0x400) >> 8][(addr & 0xFF) >> 3];
    value = (uint32_t)((addr & 4) ? c.im : c.re);
  } else if (addr >= 0x0200 && addr < 0x0300) {
    int p = (int)((addr - 0x200) >> 6);
    switch (addr & 0x3F) {
      case 0x00: value = mode_req_[p]; break;
      case 0x04: value = period_[p]; break;
      case 0x08: value = deadline_[p]; break;
      case 0x0C: value = phase_[p]; break;
      case 0x10:
        value = (outcome_[p] & 15) | (health_[p].quarantined ? 1u << 4 : 0) |
                (std::min<uint32_t>(health_[p].consecutive, 255) << 8);
        break;
      case 0x14: value = fault_count_[p]; break;
      case 0x18: value = miss_count_[p]; break;
      case 0x1C: value = (uint32_t)hld_sext((uint32_t)min_slack_[p], 8); break;
      case 0x20: value = (uint32_t)hld_sext((uint32_t)last_nmse_[p], 16); break;
      case 0x24: value = capture_index_[p]; break;
      case 0x28: value = 0; break;
      case 0x2C: value = gain_ref_[p]; break;
      case 0x30: value = complete_count_[p]; break;
      case 0x34: value = hld_eng_delay_word(held_[p]); break;
      default: return false;
    }
  } else if (addr >= kTermCfgBase && addr < kTermCfgBase + 4 * kHldDpdTerms) {
    value = term_cfg_[(addr - kTermCfgBase) / 4];
  } else if (addr >= kBasisBase && addr < kBasisBase + 4 * kHldEngMaxBasis) {
    value = basis_cfg_[(addr - kBasisBase) / 4];
  } else {
    switch (addr) {
      case 0x100: value = slot_len_; break;
      case 0x104: value = settle_; break;
      case 0x108: value = obs_offset_; break;
      case 0x10C: value = num_basis_; break;
      case 0x110: value = mu_; break;
      case 0x114: value = lambda_; break;
      case 0x118: value = fault_limit_; break;
      case 0x11C: value = nmse_margin_; break;
      case 0x120: value = (uint32_t)hld_sext(nmse_ceiling_, 16); break;
      case 0x124: value = obs_power_min_; break;
      case 0x128: value = sat_limit_; break;
      case 0x12C: value = corr_min_; break;
      case 0x130: value = tx_power_min_; break;
      case 0x134: value = eng_status(); break;
      case 0x138: value = slot_; break;
      default: return false;
    }
  }
  if (data) *data = value;
  return true;
}

bool HldEngineModel::good_word_before(uint32_t addr, uint32_t* value) const {
  addr &= 0xFFFC;
  if (addr >= 0xA400 && addr < 0xA400 + 8 * kHldEngMaxBasis) {
    const std::vector<HldEngCoef>* vector = solve_open_ ? &solve_open_vector_ : nullptr;
    for (int p = 0; p < kHldEngPaths && !vector; p++)
      if (start_moving_[p]) vector = &start_vector_[p];
    if (!vector) return false;
    const HldEngCoef& c = (*vector)[(addr - 0xA400) >> 3];
    *value = (uint32_t)((addr & 4) ? c.im : c.re);
    return true;
  }
  if (addr < 0xA800 || addr >= 0xAC00) return false;
  int p = (int)((addr - 0xA800) >> 8);
  if (start_moving_[p]) {
    const HldEngCoef& c = start_vector_[p][(addr & 0xFF) >> 3];
    *value = (uint32_t)((addr & 4) ? c.im : c.re);
    return true;
  }
  if (cut_open_[p] && !health_[p].have_good) {
    const HldEngCoef& c = cut_vector_[p][(addr & 0xFF) >> 3];
    *value = (uint32_t)((addr & 4) ? c.im : c.re);
    return true;
  }
  if (!good_moving_[p]) return false;
  const HldEngCoef& c = good_before_[p][(addr & 0xFF) >> 3];
  *value = (uint32_t)((addr & 4) ? c.im : c.re);
  return true;
}

bool HldEngineModel::reg_write(uint32_t addr, uint32_t data) {
  addr &= 0xFFFC;
  if (addr >= 0x8000) return false;
  if (addr >= 0x0400 && addr < 0x0800) {
    if (owner_mode((int)((addr - 0x400) >> 8)) == 2) return false;
  } else if (addr >= 0x0200 && addr < 0x0300) {
    switch (addr & 0x3F) {
      case 0x10:
      case 0x1C:
      case 0x20:
      case 0x24:
        return false;
      case 0x00:
      case 0x04:
      case 0x08:
      case 0x0C:
      case 0x14:
      case 0x18:
      case 0x28:
      case 0x2C:
      case 0x30:
        break;
      default:
        return false;
    }
  } else if (addr >= kBasisBase && addr < kBasisBase + 4 * kHldEngMaxBasis) {
  } else if (addr >= kTermCfgBase && addr < kTermCfgBase + 4 * kHldDpdTerms) {
  } else if (addr == 0x134 || addr == 0x138) {
    return false;
  } else if (!(addr >= 0x100 && addr <= 0x130)) {
    return false;
  }
  pending_.push_back(PendingWrite{addr, data});
  return true;
}

void HldEngineModel::apply_write(const PendingWrite& write) {
  uint32_t addr = write.addr;
  uint32_t data = write.data;

  if (addr >= 0x0400 && addr < 0x0800) {
    HldEngCoef& c = store_[(addr - 0x400) >> 8][(addr & 0xFF) >> 3];
    ((addr & 4) ? c.im : c.re) = hld_sext(data, 24);
    return;
  }
  if (addr >= 0x0200 && addr < 0x0300) {
    int p = (int)((addr - 0x200) >> 6);
    switch (addr & 0x3F) {
      case 0x00:
        mode_req_[p] = data & 3;
        if (paths_[p]) paths_[p]->set_mode_status(mode_req_[p], (uint32_t)mode_[p]);
        break;
      case 0x04: period_[p] = data & 0xFF; break;
      case 0x08: deadline_[p] = data & 0xFF; break;
      case 0x0C: phase_[p] = data & 0xFF; break;
      case 0x14: fault_count_[p] = 0; break;
      case 0x18: miss_count_[p] = 0; break;
      case 0x28:
        if (data & 1) {
          health_[p].quarantined = false;
          health_[p].consecutive = 0;
          held_[p].held = false;
          held_cleared_[p] = true;
        }
        break;
      case 0x2C:
        gain_ref_[p] = data & 0xFFFF;
        gain_written_[p] = true;
        break;
      case 0x30: complete_count_[p] = 0; break;
      default: break;
    }
    return;
  }
  if (addr >= kTermCfgBase && addr < kTermCfgBase + 4 * kHldDpdTerms) {
    term_cfg_[(addr - kTermCfgBase) / 4] = data & 0x1E;
    return;
  }
  if (addr >= kBasisBase && addr < kBasisBase + 4 * kHldEngMaxBasis) {
    basis_cfg_[(addr - kBasisBase) / 4] = data & 0x3F;
    return;
  }
  switch (addr) {
    case 0x100: slot_len_ = data & 0xFFFFF; break;
    case 0x104: settle_ = data & 0xFFF; break;
    case 0x108: obs_offset_ = data & 0xFFF; break;
    case 0x10C: num_basis_ = data & 0x3F; break;
    case 0x110: mu_ = data & 0xFFFF; break;
    case 0x114: lambda_ = data & 0xFFFF; break;
    case 0x118: fault_limit_ = data & 0xFF; break;
    case 0x11C: nmse_margin_ = data & 0xFFFF; break;
    case 0x120: nmse_ceiling_ = data & 0xFFFF; break;
    case 0x124: obs_power_min_ = data & 0xFFFF; break;
    case 0x128: sat_limit_ = data & 0x3FF; break;
    case 0x12C: corr_min_ = data & 0xFFFF; break;
    case 0x130: tx_power_min_ = data & 0xFFFF; break;
    default: break;
  }
}

// ----------------------------------------------------------------------------
// Outcomes and counters
// ----------------------------------------------------------------------------
static void count_up(uint32_t* counter) {
  if (*counter != 0xFFFFFFFFu) (*counter)++;
}

void HldEngineModel::count_miss(int path) {
  count_up(&miss_count_[path]);
  ev_miss_[path] = true;
  irq_events_ |= 1u << (24 + path);
}

void HldEngineModel::record_outcome(int path, int outcome) {
  Health& h = health_[path];
  outcome_[path] = (uint32_t)outcome;
  if (hld_eng_outcome_is_fault(outcome)) {
    count_up(&fault_count_[path]);
    ev_fault_[path] = true;
    irq_events_ |= 1u << (16 + path);
    h.consecutive++;
    if (job_config(path).fault_limit != 0 && h.consecutive >= job_config(path).fault_limit && !h.quarantined) {
      h.quarantined = true;
      irq_events_ |= 1u << (20 + path);
      // Quarantine leaves the last good set applied even after a fault that arms no swap back
      if (h.applied == kAppliedCandidate && mode_[path] == 2) {
        arm_next_[path] = true;
        h.applied = kAppliedGood;
      }
    }
  } else if (outcome == kHldOutCommitted || outcome == kHldOutNoSignal || outcome == kHldOutNone) {
    h.consecutive = 0;
  }
}

void HldEngineModel::finish_job(int path, int outcome, int last_slot) {
  Job& job = job_[path];
  if (outcome >= 0) record_outcome(path, outcome);
  count_up(&complete_count_[path]);
  ev_complete_[path] = true;
  bool missed = last_slot > job.deadline;
  if (missed) count_miss(path);
  if (job.record >= 0) {
    JobRecord& rec = jobs_[job.record];
    if (outcome >= 0) rec.outcome = outcome;
    rec.complete_slot = last_slot;
    rec.missed = missed;
  }
  job = Job();
}

void HldEngineModel::set_hold(int path, bool hold) {
  hold_[path] = hold;
  if (paths_[path]) paths_[path]->set_swap_hold(hold);
}

// The hold stays on until the hand-over clock even with nothing held, so every request before then is
// held and merges. An engine reset held over several clocks calls this in each of them and must not push
// the hand-over back.
void HldEngineModel::release_hold(int path, int64_t hand_over_clock) {
  if (!hold_[path]) return;
  if (hand_over_[path] < 0 || hand_over_clock < hand_over_[path]) hand_over_[path] = hand_over_clock;
}

// The hold is released at the end of the hand-over clock, after the path took the writes of that clock, so
// the swap is armed from the next clock, as after a SWAP_REQ performed in the hand-over clock.
void HldEngineModel::hand_over(int64_t through) {
  for (int p = 0; p < kHldEngPaths; p++) {
    if (hand_over_[p] < 0 || hand_over_[p] > through) continue;
    hand_over_[p] = -1;
    set_hold(p, false);
  }
}

// ----------------------------------------------------------------------------
// Capture
// ----------------------------------------------------------------------------
void HldEngineModel::capture_end(int outcome, int64_t hand_over_clock) {
  int p = capture_.path;
  Job& job = job_[p];
  capture_.active = false;
  capture_.phase = kDone;
  job.capture_end = (int64_t)clock_;
  capture_end_slot_ = slot_;
  capture_end_clock_ = slot_clock_;
  // The hand-over never falls after clock 2 of the next slot
  int64_t latest = slot_start_clock() + (int64_t)slot_len_active_ + kAbortHandOver;
  release_hold(p, std::min(hand_over_clock, latest));
  if (outcome == kHldOutNone) return;
  job.ended = true;
  job.outcome = outcome;
  if (job.kind == kAdapt && health_[p].applied == kAppliedCandidate &&
      (outcome == kHldOutCaptureGap || outcome == kHldOutFeedback || outcome == kHldOutSaturation ||
       outcome == kHldOutAlignment))
    job.roll_back = true;
}

HldEngineModel::ClockRecord HldEngineModel::record_clock(bool obs_tvalid, const HldIq& obs0,
                                                         const HldIq& obs1) const {
  ClockRecord record;
  for (int p = 0; p < kHldEngPaths; p++) {
    if (!paths_[p]) continue;
    const HldTap& tap = paths_[p]->tap();
    TapRecord& entry = record.tap[p];
    entry.adv = tap.adv;
    entry.real = tap.real;
    entry.armed = tap.swap_armed;
    entry.index = tap.index;
    entry.lane[0] = tap.lane[0];
    entry.lane[1] = tap.lane[1];
  }
  record.obs_valid = obs_tvalid;
  record.obs[0] = obs0;
  record.obs[1] = obs1;
  return record;
}

void HldEngineModel::capture_step(const ClockRecord& record, uint32_t clock) {
  if (!capture_.active) return;
  Capture& c = capture_;
  int p = c.path;
  const TapRecord& tap = record.tap[p];
  uint32_t settle = std::min<uint32_t>(c.settle, 2048);
  uint32_t offset = std::min<uint32_t>(c.offset, 2048);
  const int64_t hand_over_clock = slot_start_clock() + clock + kHandOverDelay;

  // Settling counts valid observed beats from the clock in which obs_path_sel shows the path
  if (clock < kSelectClock) return;

  if (c.phase == kSettle) {
    if (settle > 0) {
      if (record.obs_valid) c.settled++;
      if (c.settled >= settle) c.phase = kWaitStart;
      return;
    }
    c.phase = kWaitStart;
  }

  if (c.phase == kWaitStart) {
    if (!tap.adv || tap.armed) return;
    c.phase = kRunning;
    c.first_clock = clock;
    c.u.assign(kHldEngSamples, HldIq{0, 0});
    c.y.assign(kHldEngSamples, HldIq{0, 0});
    Job& job = job_[p];
    if (job.record >= 0) jobs_[job.record].capture_index = tap.index;
    job.have_index = true;
    job.index = tap.index;
    capture_index_[p] = tap.index;
    capture_start_clock_ = clock;
  }

  // Transmit window
  int64_t k = (int64_t)clock - c.first_clock;
  if (k < kHldEngBeats) {
    if (!tap.adv || !tap.real) {
      capture_end(kHldOutCaptureGap, hand_over_clock);
      return;
    }
    for (int lane = 0; lane < 2; lane++) {
      const HldIq& s = tap.lane[lane];
      c.u[2 * k + lane] = s;
      c.seg_power_u += (int64_t)s.i * s.i + (int64_t)s.q * s.q;
    }
    if ((k & 255) == 255) {
      bool quiet = (c.seg_power_u >> 25) < (int64_t)c.tx_power_min;
      c.seg_power_u = 0;
      if (quiet) {
        capture_end(kHldOutNoSignal, hand_over_clock);
        return;
      }
    }
  }

  // Observed window
  int64_t ko = k - offset;
  if (ko >= 0 && ko < kHldEngBeats) {
    if (!record.obs_valid) {
      capture_end(kHldOutFeedback, hand_over_clock);
      return;
    }
    for (int lane = 0; lane < 2; lane++) {
      const HldIq& beat = record.obs[lane];
      HldIq s{hld_sext((uint32_t)beat.i, 16), hld_sext((uint32_t)beat.q, 16)};
      c.y[2 * ko + lane] = s;
      c.seg_power_y += (int64_t)s.i * s.i + (int64_t)s.q * s.q;
      if (s.i == -32768 || s.i == 32767 || s.q == -32768 || s.q == 32767) c.seg_sat++;
    }
    if ((ko & 255) == 255) {
      bool low = (c.seg_power_y >> 25) < (int64_t)c.obs_power_min;
      bool sat = c.seg_sat > c.sat_limit;
      c.seg_power_y = 0;
      c.seg_sat = 0;
      if (low) {
        capture_end(kHldOutFeedback, hand_over_clock);
        return;
      }
      if (sat) {
        capture_end(kHldOutSaturation, hand_over_clock);
        return;
      }
    }
  }

  if (k >= kHldEngBeats - 1 && ko >= kHldEngBeats - 1) {
    capture_end(kHldOutNone, hand_over_clock);
    capture_analysed(p);
    job_[p].align_due = (int64_t)clock_ + kAlignEnd;
  }
}

int HldEngineModel::accumulate_clocks(int basis) {
  static const int clocks[kHldEngMaxBasis + 1] = {
      4022,  11962, 11962, 19902, 19912, 31854, 27842,  39790,  35780,  47726,  47726,
      51654, 55668, 63600, 63598, 71534, 71536, 79476,  79482,  91426,  87406,  95352,
      99362, 103286, 107298, 111228, 115238, 123170, 123170, 127104, 127102, 135038, 140720};
  return clocks[std::max(0, std::min(basis, kHldEngMaxBasis))];
}

// Alignment with its outcome, then the accumulation, each in its own end clock
void HldEngineModel::work_ends() {
  for (int p = 0; p < kHldEngPaths; p++) {
    Job& job = job_[p];
    if (job.state != kCapture || job.draining) continue;
    if (job.align_due == (int64_t)clock_) {
      job.align_due = -1;
      analyse(p);
      publish_capture(p);
    }
    if (job.accumulate_due == (int64_t)clock_) {
      job.accumulate_due = -1;
      job.solve = true;
      publish_capture(p);
    }
  }
}

void HldEngineModel::model_fail(const std::string& what) {
  if (!error_.empty()) return;
  error_ = "slot " + std::to_string(slot_) + " clock " + std::to_string(slot_clock_) + ": " + what;
}

void HldEngineModel::analyse(int path) {
  Job& job = job_[path];
  Health& h = health_[path];
  const Capture& c = capture_;

  last_capture_.path = path;
  last_capture_.slot = (int)slot_;
  last_capture_.u = c.u;
  last_capture_.y = c.y;
  job.bin = hld_eng_highest_bin(c.u);
  job.captured = true;

  bool adapt = job.kind == kAdapt;
  const JobConfig& config = job_config(path);
  // the held-delay decision of this capture, made on HELD and DH as read in its clock
  HldEngHeldDelay decided = held_seen_[path];
  align_ = hld_eng_align(c.u, c.y, config.corr_min, config.gain_ref, adapt, &decided);
  if (align_.outcome != kHldOutNone) {
    job.ended = true;
    job.outcome = align_.outcome;
    if (adapt && h.applied == kAppliedCandidate) job.roll_back = true;
    return;
  }
  job.have_nmse = true;
  job.nmse = align_.nmse;
  if (align_.latched) {
    job.latched_gain = (int32_t)align_.gain_ref;
    schedule_gain_latch(path, held_capture_end_[path] + kGainLatchDelay, align_.gain_ref);
  }

  if (!adapt) {
    job.ended = true;
    job.outcome = kHldOutCommitted;
    return;
  }

  // Health
  if (h.applied == kAppliedCandidate) {
    int32_t nmse = align_.nmse;
    int32_t ceiling = hld_sext(config.nmse_ceiling, 16);
    if (nmse - h.reference > (int32_t)config.nmse_margin || nmse > ceiling) {
      job.ended = true;
      job.outcome = kHldOutRolledBack;
      job.roll_back = true;
      return;
    }
    good_before_[path] = h.have_good ? h.good : std::vector<HldEngCoef>(kHldEngMaxBasis);
    good_moving_[path] = true;
    h.good = h.candidate;
    h.good_bin = h.candidate_bin;
    h.applied = kAppliedGood;
  }
  h.have_reference = true;
  h.reference = align_.nmse;

  // Normal equations of the set applied during the capture
  HldEngBasis basis = config_basis(config);
  job.normal = hld_eng_accumulate(c.u, align_.error, basis, h.good.data(), h.good_bin, config.mu);
  job.accumulate_due = (int64_t)clock_ + accumulate_clocks(basis.count);
}

// ----------------------------------------------------------------------------
// Slot ends
// ----------------------------------------------------------------------------
void HldEngineModel::end_capture_slot(int path) {
  Job& job = job_[path];
  int last = job.slot;

  if (job.kind == kStart) {
    job.state = kSolve;
    if (job.start.empty()) {
      model_fail("starting-vector job of path " + std::to_string(path) + " took no vector in clock 5");
      job.start.assign(store_[path], store_[path] + kHldEngMaxBasis);
    }
    start_moving_[path] = true;
    start_vector_[path] = job.start;
    return;
  }

  publish_capture(path);

  // Checks still in flight, or the capture still running: no beat is taken from clock 0 on and the job ends
  // in clock kDrainEndClock. clock_ is already the first clock of the next slot.
  bool running = capture_.active && capture_.path == path;
  bool in_flight = job.capture_end >= 0 && job.capture_end + kCheckLatency > (int64_t)clock_;
  if (running || in_flight) {
    if (running) capture_end(kHldOutNone, (int64_t)clock_ + kAbortHandOver);
    job.draining = true;
    job.align_due = -1;
    job.accumulate_due = -1;
    return;
  }

  // Overrun abort in step 1
  if (!job.ended && !job.solve) {
    if (capture_.active && capture_.path == path) capture_end(kHldOutNone, (int64_t)clock_ + kAbortHandOver);
    job.ended = true;
    job.outcome = kHldOutOverrun;
  }

  if (job.ended) {
    if (job.roll_back) {
      record_outcome(path, job.outcome);
      if (job.record >= 0) jobs_[job.record].outcome = job.outcome;
      if (!arm_next_[path]) arm_next_[path] = true;
      health_[path].applied = kAppliedGood;
      job.state = kWaitSwap;
      return;
    }
    finish_job(path, job.outcome, last);
    return;
  }
  job.state = kSolve;
}

// The status registers may change at any clock of the slot in which their work ends, so the model
// publishes them as soon as the capture ends and again at the end of the slot.
void HldEngineModel::publish_capture(int path) {
  Job& job = job_[path];
  if (job.have_index) capture_index_[path] = job.index;
  if (job.captured) last_capture_bin_ = job.bin;
  if (job.have_nmse) {
    last_nmse_[path] = std::max(-32768, std::min(32767, job.nmse));
    if (job.record >= 0) jobs_[job.record].nmse = last_nmse_[path];
  }
  if (job.record >= 0) {
    JobRecord& rec = jobs_[job.record];
    rec.captured = job.captured;
    rec.highest_bin = job.bin;
    rec.lag = align_.lag;
    rec.delay = align_.delay;
    rec.estimate = align_.estimate;
    rec.acquired = align_.acquired;
    rec.gain_ref = gain_ref_[path];
    rec.applied = health_[path].applied;
  }
  if (job.solve) {
    for (HldEngEntry& e : ne_window_) e = HldEngEntry();
    int k = 0;
    for (const HldEngEntry& e : job.normal.a) ne_window_[k++] = e;
    for (const HldEngEntry& e : job.normal.b) ne_window_[k++] = e;
    normal_ = job.normal;
  }
}

// The job ends with the first check result among the beats up to the end of its dispatch slot, or as an
// overrun. Its swap back reaches the path in this clock.
void HldEngineModel::end_drained_job(int path) {
  Job& job = job_[path];
  int outcome = job.ended ? job.outcome : kHldOutOverrun;
  if (job.roll_back) {
    if (paths_[path]) paths_[path]->engine_arm_swap();
    health_[path].applied = kAppliedGood;
    record_outcome(path, outcome);
    if (job.record >= 0) jobs_[job.record].outcome = outcome;
    job.draining = false;
    job.state = kWaitSwap;
    return;
  }
  finish_job(path, outcome, (int)slot_);
}

HldEngineModel::SolveResult HldEngineModel::solve_result(int path) {
  const Job& job = job_[path];
  const JobConfig& config = job_config(path);
  HldEngBasis basis = config_basis(config);
  SolveResult result;

  if (job.kind == kStart) {
    result.vector = job.start;
    if (basis.count == 0) {
      result.outcome = kHldOutSolver;
      return result;
    }
  } else {
    HldEngSolve solve = hld_eng_solve(job.normal, config.lambda, health_[path].good.data());
    result.solved = true;
    if (solve.fault) {
      result.outcome = kHldOutSolver;
      return result;
    }
    result.cn = solve.cn;
    for (int j = 0; j < (int)solve.cn.size(); j++) result.vector[j] = solve.cn[j];
    result.bin = hld_eng_fill_bin(job.normal.highest_bin);
  }

  if (!hld_eng_convert(result.vector.data(), basis, config.term_cfg, result.bin, &result.tables)) {
    result.outcome = kHldOutConversion;
    return result;
  }
  if (paths_[path]->write_blocked()) result.outcome = kHldOutOverrun;
  return result;
}

// Load into the inactive bank
void HldEngineModel::load_tables(int path, const HldEngTables& tables) {
  HldTxPathModel* target = paths_[path];
  for (int t = 0; t < kHldDpdTerms; t++) {
    target->engine_load_term(t, tables.term_cfg[t]);
    for (int i = 0; i < kHldLutDepth; i++) target->engine_load_lut(t, i, tables.lut_re[t][i], tables.lut_im[t][i]);
  }
}

// The conversion of a starting vector counts as a solve, so the solve window shows the vector it converted
void HldEngineModel::show_start_vector(int path, const std::vector<HldEngCoef>& vector) {
  for (int j = 0; j < kHldEngMaxBasis; j++) cn_window_[j] = vector[j];
  solve_open_ = false;
  if (job_[path].record >= 0) jobs_[job_[path].record].converted = true;
}

void HldEngineModel::end_solve_slot(int path) {
  Job& job = job_[path];
  Health& h = health_[path];
  int last = job.slot + 1;
  start_moving_[path] = false;
  last_solve_path_ = path;
  SolveResult result = solve_result(path);

  if (result.solved && job.record >= 0) jobs_[job.record].solved = true;
  if (result.solved && result.outcome != kHldOutSolver) {
    for (HldEngCoef& c : cn_window_) c = HldEngCoef();
    for (int j = 0; j < (int)result.cn.size(); j++) cn_window_[j] = result.cn[j];
    if (job.record >= 0) jobs_[job.record].cn = result.cn;
    solve_open_ = false;
  }
  if (job.kind == kStart && result.outcome != kHldOutSolver) show_start_vector(path, result.vector);
  if (result.outcome != kHldOutCommitted) {
    finish_job(path, result.outcome, last);
    return;
  }
  load_tables(path, result.tables);

  if (job.kind == kStart) {
    h.have_good = true;
    h.good = result.vector;
    h.good_bin = 63;
    h.applied = kAppliedGood;
    h.have_reference = false;
    cut_open_[path] = false;
  } else {
    h.candidate = result.vector;
    h.candidate_bin = result.bin;
    h.applied = kAppliedCandidate;
  }
  record_outcome(path, kHldOutCommitted);
  if (job.record >= 0) jobs_[job.record].outcome = kHldOutCommitted;
  arm_next_[path] = true;
  job.state = kWaitSwap;
}

// The store of a solved vector can still run through the reset, and its words can be read from either vector
// until it ends (section 7). Its end is not specified, so the old words stay allowed until the window next
// changes.
void HldEngineModel::store_through_reset(Job& job, const SolveResult& result) {
  solve_open_vector_.assign(cn_window_, cn_window_ + kHldEngMaxBasis);
  for (HldEngCoef& c : cn_window_) c = HldEngCoef();
  for (int j = 0; j < (int)result.cn.size(); j++) cn_window_[j] = result.cn[j];
  solve_open_ = true;
  if (job.record >= 0) {
    jobs_[job.record].solved = true;
    jobs_[job.record].cn = result.cn;
  }
}

// First clock of an engine reset in a solve slot. Work that reached its outcome before this clock keeps it,
// so a fault stays counted with its flag, a starting vector whose load ended is the last good vector and a
// solved vector is stored whole for the solve window. No completion follows, because step 1 never comes. A
// reset among the possible outcome clocks leaves the windows open between both vectors, while a fault there
// cannot be predicted and fails the model. The conversion fault clocks are applied to every conversion
// fault, although a fault in a bin other than the measured one may be reported in another clock.
void HldEngineModel::cut_solve_slot(int path) {
  Job& job = job_[path];
  SolveResult result = solve_result(path);
  const bool load = result.outcome == kHldOutCommitted || result.outcome == kHldOutOverrun;
  const int64_t offset = job.kind == kStart ? 0 : solve_end_.solve;
  int64_t first = load ? solve_end_.load_first : solve_end_.fault_first;
  int64_t last = load ? solve_end_.load_last : solve_end_.fault_last;
  if (first < 0 || last < 0 || result.outcome == kHldOutSolver || result.outcome == kHldOutOverrun) {
    first = 0;
    last = (int64_t)slot_len_active_ - 1;
  } else {
    first += offset;
    last += offset;
  }
  const int64_t reset = (int64_t)slot_clock_;
  const bool ended = last < reset;
  const bool open = !ended && first < reset;

  if (result.outcome != kHldOutCommitted) {
    if (open)
      model_fail("engine reset in clock " + std::to_string(reset) + " of the solve slot of path " +
                 std::to_string(path) + " may fall before or after its fault, which the model cannot place");
    if (!ended) return;
    if (job.kind == kStart && result.outcome == kHldOutConversion) show_start_vector(path, result.vector);
    if (job.kind != kStart && result.solved && result.outcome != kHldOutSolver) store_through_reset(job, result);
    const Health& h = health_[path];
    const uint32_t limit = job_config(path).fault_limit;
    if (limit != 0 && h.consecutive + 1 >= limit && !h.quarantined) irq_events_ |= 1u << (20 + path);
    count_up(&fault_count_[path]);
    ev_fault_[path] = true;
    irq_events_ |= 1u << (16 + path);
    return;
  }

  if (job.kind == kStart && open) {
    cut_open_[path] = true;
    cut_vector_[path] = result.vector;
    solve_open_ = true;
    solve_open_vector_ = result.vector;
  }
  if (job.kind != kStart && open) {
    solve_open_ = true;
    solve_open_vector_.assign(kHldEngMaxBasis, HldEngCoef());
    for (int j = 0; j < (int)result.cn.size(); j++) solve_open_vector_[j] = result.cn[j];
  }
  if (!ended) return;
  if (job.kind != kStart) store_through_reset(job, result);
  load_tables(path, result.tables);
  if (job.kind == kStart) {
    show_start_vector(path, result.vector);
    kept_good_[path] = result.vector;
    cut_open_[path] = false;
  }
  if (job.record >= 0) jobs_[job.record].outcome = kHldOutCommitted;
}

// ----------------------------------------------------------------------------
// Slot boundary
// ----------------------------------------------------------------------------
// End of clock 0. A swap armed in clock 0 or clock 1 and a request still held by a capture stop the change.
// The path's armed state now is its state in clock 1, with the requests of clock 0 and a hand-over in
// clock 0 included. The path judges the software writes of clock 1 by the new mode.
void HldEngineModel::decide_modes() {
  for (int p = 0; p < kHldEngPaths; p++) {
    mode_due_[p] = -1;
    int requested = mode_req_[p] == 3 ? 0 : (int)mode_req_[p];
    if (requested == mode_[p]) continue;
    if (busy_at_mode_[p] || armed_at_mode_[p]) continue;
    if (paths_[p] && (paths_[p]->swap_armed() || paths_[p]->swap_held())) continue;
    mode_due_[p] = requested;
    if (paths_[p]) paths_[p]->set_engine_owned(requested == 2);
  }
}

void HldEngineModel::update_modes() {
  for (int p = 0; p < kHldEngPaths; p++) {
    int requested = mode_due_[p];
    mode_due_[p] = -1;
    if (requested < 0) continue;
    // Leaving ADAPT drops the sets and the reference but keeps the quarantine and the consecutive-fault
    // count, which only QUARANTINE_CLEAR and an engine reset clear.
    if (mode_[p] == 2) {
      keep_good_window(p);
      Health left;
      left.quarantined = health_[p].quarantined;
      left.consecutive = health_[p].consecutive;
      health_[p] = left;
      good_moving_[p] = false;
    }
    held_[p].held = false;
    mode_[p] = requested;
    if (requested == 0) job_[p] = Job();
    if (paths_[p]) {
      paths_[p]->set_engine_owned(requested == 2);
      paths_[p]->set_mode_status(mode_req_[p], (uint32_t)requested);
    }
  }
}

// Step 1, in clock 0 of the new slot. The later steps run in clocks 1 to 5 (clock()).
void HldEngineModel::boundary(int next_slot) {
  for (int p = 0; p < kHldEngPaths; p++)
    if (job_[p].state == kSolve) end_solve_slot(p);
  for (int p = 0; p < kHldEngPaths; p++)
    if (job_[p].state == kCapture) end_capture_slot(p);

  slot_ = (uint32_t)next_slot;
  slot_clock_ = 0;
  slot_len_active_ = slot_len_taken();
  capture_path_ = -1;
  capture_start_clock_ = -1;
  released_ = false;
  for (bool& moving : good_moving_) moving = false;

  // The release sees each path as it stands now, so a swap beat in clocks 0 to 2 completes after it
  for (int p = 0; p < kHldEngPaths; p++) {
    JobState state = job_[p].state;
    busy_at_release_[p] = state != kIdle;
    busy_at_mode_[p] = state == kCapture || state == kSolve || state == kWaitSwap;
    armed_at_mode_[p] = false;
  }
}

void HldEngineModel::release_jobs() {
  for (int p = 0; p < kHldEngPaths; p++) {
    if (mode_[p] == 0 || health_[p].quarantined) continue;
    uint32_t period = period_taken_[p], phase = phase_taken_[p];
    bool due = period == 0 ? slot_ == phase : slot_ >= phase && (slot_ - phase) % period == 0;
    if (!due) continue;
    // a dropped release still closes the slot to older pending jobs
    released_ = true;
    if (busy_at_release_[p] || job_[p].state != kIdle) {
      count_miss(p);
      outcome_[p] = kHldOutDropped;
      JobRecord rec;
      rec.path = p;
      rec.release = (int)slot_;
      rec.deadline = (int)slot_ + (int)deadline_[p];
      rec.outcome = kHldOutDropped;
      jobs_.push_back(rec);
      continue;
    }
    Job job;
    job.state = kPending;
    job.release = (int)slot_;
    job.deadline = (int)slot_ + (int)deadline_[p];
    job_[p] = job;
  }
}

void HldEngineModel::check_slack() {
  for (int p = 0; p < kHldEngPaths; p++) {
    if (job_[p].state != kPending) continue;
    int slack = job_[p].deadline - (int)slot_ - 2;
    min_slack_[p] = std::max(-128, std::min(min_slack_[p], slack));
    if (slack < 0) {
      count_miss(p);
      outcome_[p] = kHldOutDropped;
      JobRecord rec;
      rec.path = p;
      rec.release = job_[p].release;
      rec.deadline = job_[p].deadline;
      rec.outcome = kHldOutDropped;
      jobs_.push_back(rec);
      job_[p] = Job();
    }
  }
}

void HldEngineModel::dispatch() {
  int chosen = -1;
  for (int p = 0; p < kHldEngPaths; p++) {
    if (job_[p].state != kPending) continue;
    if (released_ && job_[p].release != (int)slot_) continue;
    if (chosen < 0 || job_[p].deadline < job_[chosen].deadline) chosen = p;
  }
  if (chosen < 0) return;

  Job& job = job_[chosen];
  job.state = kCapture;
  job.slot = (int)slot_;
  job.kind = mode_[chosen] == 2 ? (health_[chosen].have_good ? kAdapt : kStart) : kMonitor;

  JobRecord rec;
  rec.path = chosen;
  rec.slot = (int)slot_;
  rec.kind = job.kind;
  rec.release = job.release;
  rec.deadline = job.deadline;
  job.record = (int)jobs_.size();
  jobs_.push_back(rec);

  // The starting-vector job captures nothing, holds no request and leaves obs_path_sel where it is
  if (job.kind != kStart) capture_path_ = chosen;
}

// Clock 5: the capture takes its settings before the writes of this clock
void HldEngineModel::begin_capture() {
  if (capture_path_ < 0) return;
  capture_ = Capture();
  capture_.active = true;
  capture_.path = capture_path_;
  capture_.phase = kSettle;
  capture_.settle = settle_;
  capture_.offset = obs_offset_;
  capture_.tx_power_min = tx_power_min_;
  capture_.obs_power_min = obs_power_min_;
  capture_.sat_limit = sat_limit_;
}

// ----------------------------------------------------------------------------
// Clock
// ----------------------------------------------------------------------------
void HldEngineModel::clock(bool obs_tvalid, const HldIq& obs0, const HldIq& obs1) {
  irq_events_ = 0;
  for (bool& written : gain_written_) written = false;
  for (int p = 0; p < kHldEngPaths; p++) {
    held_start_[p] = held_[p];
    held_cleared_[p] = false;
  }
  for (int p = 0; p < kHldEngPaths; p++) ev_fault_[p] = ev_miss_[p] = ev_complete_[p] = false;

  // No slot runs while the engine reset is held, so slot 0 begins in the first clock after it
  if (engine_reset_) {
    for (const PendingWrite& write : pending_) apply_write(write);
    pending_.clear();
    take_release_rule();
    for (int p = 0; p < kHldEngPaths; p++)
      if (job_[p].state == kSolve) cut_solve_slot(p);
    // A job that ended with a fault in its dispatch slot is no longer in flight, so the fault still
    // counts. A job whose capture checks drain into the next slot is still in capture there.
    for (int p = 0; p < kHldEngPaths; p++) {
      const Job& job = job_[p];
      if (job.state != kCapture || job.draining || !job.ended || !hld_eng_outcome_is_fault(job.outcome)) continue;
      count_up(&fault_count_[p]);
      ev_fault_[p] = true;
      irq_events_ |= 1u << (16 + p);
    }
    clear_runtime();
    restart_due_ = true;
    hand_over((int64_t)clock_);
    clock_++;
    return;
  }
  if (restart_due_) {
    restart_due_ = false;
    boundary(0);
  }

  // Boundary steps see the registers as written up to the clock before
  switch (slot_clock_) {
    case kModeClock: update_modes(); break;
    case kReleaseClock: release_jobs(); break;
    case kSlackClock:
      check_slack();
      take_release_rule();
      break;
    case kDispatchClock: dispatch(); break;
    case kCaptureClock:
      begin_capture();
      take_job_config();
      break;
    case kDrainEndClock:
      for (int p = 0; p < kHldEngPaths; p++)
        if (job_[p].state == kCapture && job_[p].draining) end_drained_job(p);
      break;
    default: break;
  }

  for (const PendingWrite& write : pending_) apply_write(write);
  pending_.clear();

  // The mode change in clock 1 counts a swap armed in clock 0, so a swap beat in clock 0 still blocks it.
  // The tap shows the armed state at the start of the clock.
  if (slot_clock_ == 0)
    for (int p = 0; p < kHldEngPaths; p++) armed_at_mode_[p] = arm_next_[p] || (paths_[p] && paths_[p]->tap().swap_armed);

  // Swaps decided in step 1 are armed in clock 0
  for (int p = 0; p < kHldEngPaths; p++) {
    if (!arm_next_[p] || slot_clock_ != 0) continue;
    arm_next_[p] = false;
    if (paths_[p]) paths_[p]->engine_arm_swap();
  }

  // Completions by swap. A swap beat in the last clock of a slot completes in step 1 of the next.
  const bool last_clock = slot_clock_ + 1 >= slot_len_active_;
  for (int p = 0; p < kHldEngPaths; p++) {
    if (job_[p].state == kWaitSwap && paths_[p] && paths_[p]->events().swap_done)
      finish_job(p, -1, (int)slot_ + (last_clock ? 1 : 0));
  }

  capture_step(record_clock(obs_tvalid, obs0, obs1), slot_clock_);
  held_delay_step();
  work_ends();
  latch_gain();

  // Requests performed from clock 6 on are held, and obs_path_sel shows the path from clock 6
  if (slot_clock_ == kCaptureClock && capture_.active) {
    set_hold(capture_.path, true);
    obs_sel_ = (uint32_t)capture_.path;
  }
  hand_over((int64_t)clock_);
  if (slot_clock_ == 0) decide_modes();

  clock_++;
  slot_clock_++;
  if (slot_clock_ >= slot_len_active_) boundary((int)slot_ + 1);
}

// ----------------------------------------------------------------------------
// Job configuration
// ----------------------------------------------------------------------------
HldEngineModel::JobConfig HldEngineModel::register_config() const {
  JobConfig config;
  config.num_basis = num_basis_;
  for (int j = 0; j < kHldEngMaxBasis; j++) config.basis[j] = basis_cfg_[j];
  for (int t = 0; t < kHldDpdTerms; t++) config.term_cfg[t] = term_cfg_[t];
  config.mu = mu_;
  config.lambda = lambda_;
  config.corr_min = corr_min_;
  config.nmse_margin = nmse_margin_;
  config.nmse_ceiling = nmse_ceiling_;
  config.fault_limit = fault_limit_;
  return config;
}

// A job without a configuration of its own reads the registers
const HldEngineModel::JobConfig& HldEngineModel::job_config(int path) {
  if (job_[path].have_config) return job_[path].config;
  config_scratch_ = register_config();
  config_scratch_.gain_ref = gain_ref_[path];
  return config_scratch_;
}

HldEngBasis HldEngineModel::config_basis(const JobConfig& config) {
  HldEngBasis basis;
  basis.count = (int)std::min<uint32_t>(config.num_basis, kHldEngMaxBasis);
  for (int j = 0; j < kHldEngMaxBasis; j++) {
    basis.term[j] = (int)(config.basis[j] & 7);
    basis.power[j] = (int)((config.basis[j] >> 3) & 7);
  }
  for (int t = 0; t < kHldDpdTerms; t++) {
    basis.sig_delay[t] = (int)((config.term_cfg[t] >> 1) & 3);
    basis.env_delay[t] = (int)((config.term_cfg[t] >> 3) & 3);
  }
  return basis;
}

// Clock 5, before the writes of this clock: the job dispatched in clock 4, a starting-vector job included
void HldEngineModel::take_job_config() {
  for (int p = 0; p < kHldEngPaths; p++) {
    Job& job = job_[p];
    if (job.state != kCapture || job.slot != (int)slot_ || job.have_config) continue;
    job.config = register_config();
    job.config.gain_ref = gain_ref_[p];
    job.have_config = true;
    if (job.kind == kStart) job.start.assign(store_[p], store_[p] + kHldEngMaxBasis);
  }
}

// ----------------------------------------------------------------------------
// GAIN_REF latch
// ----------------------------------------------------------------------------
void HldEngineModel::schedule_gain_latch(int path, int64_t clock, uint32_t value) {
  gain_latch_clock_[path] = clock;
  gain_latch_value_[path] = value;
}

// A write performed in the latch clock wins, and a non-zero GAIN_REF is never replaced
void HldEngineModel::latch_gain() {
  for (int p = 0; p < kHldEngPaths; p++) {
    if (gain_latch_clock_[p] >= 0 && job_[p].state != kCapture) gain_latch_clock_[p] = -1;
    if (gain_latch_clock_[p] < 0 || gain_latch_clock_[p] > (int64_t)clock_) continue;
    gain_latch_clock_[p] = -1;
    if (!gain_written_[p] && gain_ref_[p] == 0) gain_ref_[p] = gain_latch_value_[p];
  }
}

// ----------------------------------------------------------------------------
// Last good window and release rule
// ----------------------------------------------------------------------------
// Called before the health state of a path is cleared, on leaving ADAPT and at an engine reset
void HldEngineModel::keep_good_window(int path) {
  const Health& h = health_[path];
  if (!h.have_good) return;
  kept_good_[path] = h.good;
  cut_open_[path] = false;
}

// JOB_PERIOD and JOB_PHASE as written up to the clock before, for the release at the next boundary
void HldEngineModel::take_release_rule() {
  for (int p = 0; p < kHldEngPaths; p++) {
    period_taken_[p] = period_[p];
    phase_taken_[p] = phase_[p];
  }
}

// ----------------------------------------------------------------------------
// Held delay against QUARANTINE_CLEAR
// ----------------------------------------------------------------------------
// Capture end e: the decision reads HELD and DH in clock e + kHeldReadDelay and writes them in clock
// e + kHeldWriteDelay. The analysis at the alignment end uses the HELD and DH that the decision read.
void HldEngineModel::capture_analysed(int path) {
  held_capture_end_[path] = (int64_t)clock_;
  held_read_clock_[path] = (int64_t)clock_ + kHeldReadDelay;
  held_write_clock_[path] = (int64_t)clock_ + kHeldWriteDelay;
}

// A clear performed in the write clock acts after the capture's write, so DH keeps the capture's value
// and HELD ends 0. A job aborted before these clocks, a draining one included, leaves DH and HELD as they
// are.
void HldEngineModel::held_delay_step() {
  for (int p = 0; p < kHldEngPaths; p++) {
    if (job_[p].state != kCapture || job_[p].draining) held_read_clock_[p] = held_write_clock_[p] = -1;
    if (held_read_clock_[p] == (int64_t)clock_) {
      held_read_clock_[p] = -1;
      held_seen_[p] = held_start_[p];
      held_next_[p] = held_seen_[p];
      const JobConfig& config = job_config(p);
      hld_eng_align(capture_.u, capture_.y, config.corr_min, config.gain_ref, false, &held_next_[p]);
    }
    if (held_write_clock_[p] == (int64_t)clock_ && held_read_clock_[p] < 0) {
      held_write_clock_[p] = -1;
      held_[p] = held_next_[p];
      if (held_cleared_[p]) held_[p].held = false;
    }
  }
}
