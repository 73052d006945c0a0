// ============================================================================
// engine_selftest.cpp : adaptation engine model checks and closed loop
// ============================================================================

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "hld_engine_double.h"
#include "hld_engine_model.h"
#include "hld_pa_model.h"
#include "hld_tx_model.h"

namespace {

int g_passed = 0;
int g_failed = 0;

// Slots that hold a capture ending by clock 3,000 with its alignment, and its accumulation at n basis
// functions when it solves
uint32_t monitor_slot() { return uint32_t(3000 + HldEngineModel::kAlignEnd + 1000); }
uint32_t work_slot(int basis) {
  return uint32_t(3000 + HldEngineModel::kAlignEnd + HldEngineModel::accumulate_clocks(basis) + 1000);
}

void check(bool condition, const std::string& what) {
  if (condition) {
    g_passed++;
  } else {
    g_failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::string fmt(const char* format, double a = 0, double b = 0, double c = 0) {
  char text[256];
  std::snprintf(text, sizeof(text), format, a, b, c);
  return text;
}

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
const uint32_t kSlotLen      = 0x0100;
const uint32_t kSettle       = 0x0104;
const uint32_t kObsOffset    = 0x0108;
const uint32_t kNumBasis     = 0x010C;
const uint32_t kLambda       = 0x0114;
const uint32_t kFaultLimit   = 0x0118;
const uint32_t kBasis        = 0x0180;
const uint32_t kTermCfg      = 0x0140;
const uint32_t kCoefStore    = 0x0400;

uint32_t path_reg(int p, uint32_t offset) { return 0x0200 + 0x40 * p + offset; }
const uint32_t kMode         = 0x00;
const uint32_t kJobPeriod    = 0x04;
const uint32_t kJobDeadline  = 0x08;
const uint32_t kJobPhase     = 0x0C;
const uint32_t kJobStatus    = 0x10;
const uint32_t kFaultCount   = 0x14;
const uint32_t kMissCount    = 0x18;
const uint32_t kMinSlack     = 0x1C;
const uint32_t kLastNmse     = 0x20;
const uint32_t kQuarClear    = 0x28;
const uint32_t kGainRef      = 0x2C;
const uint32_t kComplete     = 0x30;

// ============================================================================
// Bench: four path models, PAs, observation receiver and the engine
// ============================================================================
struct Bench {
  HldTxPathModel path[4];
  HldTxPathModel* ptr[4];
  std::unique_ptr<HldEngineModel> engine;
  std::vector<std::unique_ptr<HldPaPath>> pa;
  HldObsReceiver receiver;
  std::vector<std::vector<HldIq>> stimulus;
  size_t position[4] = {0, 0, 0, 0};
  bool feed[4] = {true, true, true, true};
  uint64_t clocks = 0;
  // optional record of path 0: DAC samples at full scale 1.0
  bool record_dac = false;
  std::vector<HldCx> dac;
  // transmit windows of path 0 captures, in order
  std::vector<std::vector<HldIq>> captures;
  int capture_slot = -1;

  // all paths: actuator input and DAC records at full scale 1.0
  bool record_all = false;
  std::vector<HldCx> taps_all[4];
  std::vector<uint32_t> index_all[4];
  std::vector<HldCx> dac_all[4];
  std::vector<std::vector<HldIq>> captures_all[4];

  explicit Bench(double rms = 0.2, double band = 0.12, double papr = 0.0, int point = kHldPaMild) {
    for (int p = 0; p < 4; p++) ptr[p] = &path[p];
    engine.reset(new HldEngineModel(ptr));
    for (int p = 0; p < 4; p++) {
      pa.emplace_back(new HldPaPath(hld_pa_params(p, point)));
      std::vector<HldCx> noise = hld_band_noise(1 << 16, band, rms, 11 + 7 * p);
      if (papr > 0.0) hld_crest_limit(&noise, band, papr, 8);
      std::vector<HldIq> samples(noise.size());
      for (size_t n = 0; n < noise.size(); n++)
        samples[n] = HldIq{hld_sat16(std::lround(noise[n].real() * 32768.0)),
                           hld_sat16(std::lround(noise[n].imag() * 32768.0))};
      stimulus.push_back(samples);
    }
  }

  bool write(uint32_t addr, uint32_t data) {
    bool ok = engine->reg_write(addr, data);
    step();
    return ok;
  }

  uint32_t read(uint32_t addr) {
    uint32_t value = 0;
    if (!engine->reg_read(addr, &value)) value = 0xDEADBEEF;
    return value;
  }

  void step() {
    for (int p = 0; p < 4; p++) {
      HldPathPortsOut out = path[p].outputs();
      HldPathPortsIn in;
      in.tx_tvalid = feed[p];
      in.tx_tdata = stimulus[p][position[p] % stimulus[p].size()];
      in.dac_tready = true;
      if (in.tx_tvalid && out.tx_tready) position[p]++;
      pa[p]->clock(out.dac_tvalid, out.dac0, out.dac1);
      if (record_all) {
        const HldTap& tap = path[p].tap();
        if (tap.adv && tap.real) {
          index_all[p].push_back(tap.index);
          for (int lane = 0; lane < 2; lane++) taps_all[p].push_back(HldCx(tap.lane[lane].i, tap.lane[lane].q) / 32768.0);
        }
        dac_all[p].push_back(out.dac_tvalid ? HldCx(out.dac0.i, out.dac0.q) / 32768.0 : HldCx(0, 0));
        dac_all[p].push_back(out.dac_tvalid ? HldCx(out.dac1.i, out.dac1.q) / 32768.0 : HldCx(0, 0));
      }
      if (record_dac && p == 0) {
        dac.push_back(out.dac_tvalid ? HldCx(out.dac0.i / 32768.0, out.dac0.q / 32768.0) : HldCx(0, 0));
        dac.push_back(out.dac_tvalid ? HldCx(out.dac1.i / 32768.0, out.dac1.q / 32768.0) : HldCx(0, 0));
      }
      path[p].clock(in);
    }
    const HldPaPath* const pas[4] = {pa[0].get(), pa[1].get(), pa[2].get(), pa[3].get()};
    bool valid = false;
    HldIq obs0{0, 0}, obs1{0, 0};
    receiver.clock(engine->obs_path_sel(), pas, &valid, &obs0, &obs1);
    engine->clock(valid, obs0, obs1);
    const HldEngineModel::CaptureData& last = engine->last_capture();
    if (last.slot != capture_slot) {
      capture_slot = last.slot;
      if (last.path == 0) captures.push_back(last.u);
      if (last.path >= 0) captures_all[last.path].push_back(last.u);
    }
    clocks++;
  }

  void run(uint64_t count) {
    for (uint64_t k = 0; k < count; k++) step();
  }

  void run_to_slot(uint32_t slot) {
    while (engine->slot_index() < slot) step();
  }
};

// ============================================================================
// Arithmetic facts
// ============================================================================
void test_tables() {
  check(hld_eng_r(0, 0) == 32768, "R[0][0]");
  check(hld_eng_r(63, 1) == (int)std::lround(32768.0 * 63.5 / 64), "R[63][1]");
  check(hld_eng_fd(0, 3) == 32768 && hld_eng_fd(0, 0) == 0 && hld_eng_fd(0, 7) == 0, "FD[0] is a unit tap");
  int sum = 0;
  for (int k = 0; k < 8; k++) sum += hld_eng_fd(16, k);
  check(std::abs(sum - 32768) <= 4, "FD[16] sums to unity");
  check(hld_eng_fd(16, 3) == hld_eng_fd(16, 4), "FD[16] is symmetric");
  check(hld_eng_log(1) == 0 && hld_eng_log(2) == 256 && hld_eng_log(3) == 256 + 150, "LOG of small values");
  check(hld_eng_log(1u << 20) == 256 * 20, "LOG of a power of two");
  // 10 dB below: LOG difference close to 256 * log2(10)
  int nmse = hld_eng_nmse(1000, 10000);
  check(std::abs(nmse - (-10 * 256)) <= 8, fmt("NMSE of a tenth is -10 dB (got %.0f)", nmse));
}

// Synthetic capture: y is a scaled, rotated copy of u delayed by a known fraction
void test_alignment() {
  const int length = 8192;
  std::vector<HldCx> s = hld_band_noise(length, 0.2, 0.2, 5);
  const double delays[3] = {20.25, 33.0, 47.7};
  for (double delay : delays) {
    std::vector<HldCx> spectrum = s;
    hld_fft(&spectrum, false);
    for (int k = 0; k < length; k++) {
      double f = (k < length / 2 ? k : k - length) / (double)length;
      spectrum[k] *= std::polar(1.0, -2.0 * M_PI * f * delay);
    }
    hld_fft(&spectrum, true);
    const HldCx gain = std::polar(0.7, 1.1);
    std::vector<HldIq> u(kHldEngSamples), y(kHldEngSamples);
    for (int n = 0; n < kHldEngSamples; n++) {
      u[n] = HldIq{(int32_t)std::lround(s[n + 100].real() * 32768), (int32_t)std::lround(s[n + 100].imag() * 32768)};
      HldCx v = gain * spectrum[n + 100];
      y[n] = HldIq{(int32_t)std::lround(v.real() * 32768), (int32_t)std::lround(v.imag() * 32768)};
    }
    HldEngAlign align = hld_eng_align(u, y, 0x4000, 0, true);
    check(align.outcome == kHldOutNone, fmt("alignment at delay %.2f succeeds", delay));
    check(align.lag == (int)std::lround(delay), fmt("integer lag at delay %.2f (got %.0f)", delay, align.lag));
    double measured = align.delay / 32.0;
    check(std::fabs(measured - delay) <= 3.0 / 32.0,
          fmt("fractional delay %.2f measured %.3f", delay, measured));
    double g_expected = 32768.0 / 0.7;
    check(std::fabs(align.gain_ref - g_expected) < 0.01 * g_expected,
          fmt("latched gain %.0f expected %.0f", align.gain_ref, g_expected));
    double phase = std::atan2((double)align.gain_im, (double)align.gain_re);
    check(std::fabs(std::remainder(phase + 1.1, 2 * M_PI)) < 0.01, fmt("gain phase %.3f expected -1.1", phase));
    check(align.nmse < -25 * 256, fmt("NMSE of a clean copy %.1f dB", align.nmse / 256.0));
  }

  // Uncorrelated observation
  std::vector<HldCx> other = hld_band_noise(length, 0.2, 0.2, 77);
  std::vector<HldIq> u(kHldEngSamples), y(kHldEngSamples);
  for (int n = 0; n < kHldEngSamples; n++) {
    u[n] = HldIq{(int32_t)std::lround(s[n].real() * 32768), (int32_t)std::lround(s[n].imag() * 32768)};
    y[n] = HldIq{(int32_t)std::lround(other[n].real() * 32768), (int32_t)std::lround(other[n].imag() * 32768)};
  }
  check(hld_eng_align(u, y, 0x4000, 0x8000, false).outcome == kHldOutAlignment, "uncorrelated capture is an alignment fault");
}

// Small well-conditioned system against a direct double solution
void test_solver() {
  std::mt19937 rng(3);
  std::normal_distribution<double> normal(0.0, 1.0);
  const int count = 5;
  std::vector<HldCx> truth(count);
  for (HldCx& c : truth) c = HldCx(normal(rng), normal(rng)) * 0.3;

  std::vector<std::vector<HldCx>> phi(300, std::vector<HldCx>(count));
  std::vector<HldCx> z(300);
  for (int n = 0; n < 300; n++) {
    HldCx acc = 0.0;
    for (int j = 0; j < count; j++) {
      phi[n][j] = HldCx(std::lround(normal(rng) * 8000), std::lround(normal(rng) * 8000)) * (1.0 + j);
      acc += phi[n][j] * truth[j];
    }
    z[n] = HldCx(std::lround(acc.real() + normal(rng) * 50), std::lround(acc.imag() + normal(rng) * 50));
  }
  HldEngNormal ne;
  ne.count = count;
  std::vector<HldCx> a(count * count), b(count);
  for (int i = 0; i < count; i++) {
    for (int j = i; j < count; j++) {
      int64_t re = 0, im = 0;
      for (int n = 0; n < 300; n++) {
        HldCx v = std::conj(phi[n][i]) * phi[n][j];
        re += (int64_t)v.real();
        im += (int64_t)v.imag();
      }
      ne.a.push_back(hld_eng_bfp(re, im));
    }
    int64_t re = 0, im = 0;
    for (int n = 0; n < 300; n++) {
      HldCx v = std::conj(phi[n][i]) * z[n];
      re += (int64_t)v.real();
      im += (int64_t)v.imag();
    }
    ne.b.push_back(hld_eng_bfp(re, im));
  }
  for (int i = 0; i < count; i++) {
    for (int j = i; j < count; j++) {
      const HldEngEntry& e = ne.at(i, j);
      HldCx v(std::ldexp((double)e.re, e.exp), std::ldexp((double)e.im, e.exp));
      a[i * count + j] = v;
      a[j * count + i] = std::conj(v);
    }
    b[i] = HldCx(std::ldexp((double)ne.b[i].re, ne.b[i].exp), std::ldexp((double)ne.b[i].im, ne.b[i].exp));
  }
  check(ne.at(0, 0).exp > 0, "diagonal needs a block exponent");

  bool ok = false;
  std::vector<HldCx> direct = HldEngineDouble::solve(a, b, count, 0.0, &ok);
  HldEngSolve solve = hld_eng_solve(ne, 0);
  check(ok && !solve.fault, "small system solves");
  if (ok && !solve.fault) {
    double err = 0.0, ref = 0.0;
    for (int j = 0; j < count; j++) {
      HldCx got(solve.cn[j].re / 65536.0, solve.cn[j].im / 65536.0);
      err += std::norm(got - direct[j]);
      ref += std::norm(direct[j]);
    }
    double rel = std::sqrt(err / ref);
    // 24-bit result at scale 2^-16 for values near 0.3: rounding alone gives about 2e-5
    check(rel < 1e-4, fmt("fixed solve against double, relative error %.2e", rel));
  }

  // Regularization moves the solution towards zero
  HldEngSolve damped = hld_eng_solve(ne, 65535);
  double plain = 0.0, shrunk = 0.0;
  for (int j = 0; j < count && !damped.fault && !solve.fault; j++) {
    plain += std::hypot(solve.cn[j].re, solve.cn[j].im);
    shrunk += std::hypot(damped.cn[j].re, damped.cn[j].im);
  }
  check(!damped.fault && shrunk < 0.75 * plain, "unit lambda halves the solution scale roughly");

  // Zero diagonal
  HldEngNormal broken = ne;
  broken.a[0] = HldEngEntry();
  check(hld_eng_solve(broken, 0).fault, "zero diagonal is a solver fault");
}

// Conversion range faults and the filled bins above Hr
void test_conversion() {
  HldEngBasis basis;
  basis.count = 3;
  basis.term[0] = 0;
  basis.power[0] = 0;
  basis.term[1] = 0;
  basis.power[1] = 2;
  basis.term[2] = 2;
  basis.power[2] = 7;
  uint32_t term_cfg[8] = {0, 2, 0x1E, 0, 0, 0, 0, 0};
  HldEngCoef cn[32];
  cn[0] = HldEngCoef{65536, 0};
  cn[1] = HldEngCoef{-20000, 3000};
  cn[2] = HldEngCoef{4000000, -4000000};

  HldEngTables tables;
  check(!hld_eng_convert(cn, basis, term_cfg, 63, &tables), "large power-7 coefficient faults at Hr 63");
  bool ok = hld_eng_convert(cn, basis, term_cfg, 20, &tables);
  check(ok, "the same vector converts with Hr 20");
  bool filled = true;
  for (int t = 0; t < 8; t++)
    for (int i = 21; i < 64; i++)
      filled &= tables.lut_re[t][i] == tables.lut_re[t][20] && tables.lut_im[t][i] == tables.lut_im[t][20];
  check(filled, "bins above Hr repeat bin Hr");
  int64_t expected = ((int64_t)65536 * 32768 + (int64_t)-20000 * hld_eng_r(5, 2) + (1 << 14)) >> 15;
  check(tables.lut_re[0][5] == expected, "LUT entry from its formula");
  check(tables.term_cfg[0] == 1 && tables.term_cfg[1] == 2 && tables.term_cfg[2] == 0x1F,
        "term enables follow the basis table");
}

// ============================================================================
// Accumulation clocks
// ============================================================================
// C(N) is counted in sweeps of the 3,965 samples n = 3 .. 3967 at one sample
// per clock, with the pass order of the specification: a pass of A entries
// alone runs while the target is formed, and a pass that holds a B entry
// starts after the whole target. With no basis function only Hr is formed,
// in one sweep of n = 0 .. 3967. The fill of a pass and the latency at either
// end are not specified, so the count is a floor and C(N) must lie less than
// one sweep above it.
const int kSweepSamples = kHldEngAlignLen - 3;
const int kPassEntries  = 16;

struct AccumulationCount {
  int entries;
  int passes;
  int matrix_passes;
  int target_clocks;
  int sweeps;
  int clocks;
};

AccumulationCount count_accumulation(int basis) {
  AccumulationCount count;
  int matrix = basis * (basis + 1) / 2;
  count.entries = matrix + basis;
  count.passes = (count.entries + kPassEntries - 1) / kPassEntries;
  count.matrix_passes = matrix / kPassEntries;
  count.target_clocks = std::max(2, basis + (basis & 1));

  if (basis == 0) {
    count.sweeps = 1;
    count.clocks = kHldEngAlignLen;
    return count;
  }
  count.sweeps = std::max(count.target_clocks, count.matrix_passes) + count.passes - count.matrix_passes;
  count.clocks = count.sweeps * kSweepSamples;
  return count;
}

void test_accumulation_clocks() {
  std::printf("accumulation clocks   N  entries  passes  target  sweeps    count     C(N)  difference\n");
  for (int basis = 0; basis <= kHldEngMaxBasis; basis++) {
    AccumulationCount count = count_accumulation(basis);
    int table = HldEngineModel::accumulate_clocks(basis);
    std::printf("                    %3d  %7d  %6d  %6d  %6d  %7d  %7d  %10d\n", basis, count.entries, count.passes,
                basis == 0 ? 0 : count.target_clocks, count.sweeps, count.clocks, table, table - count.clocks);

    std::string label = fmt("accumulation_clocks N %.0f: C(N) %.0f", basis, table);
    check(table >= count.passes * kSweepSamples, label + fmt(" covers %.0f passes of the window", count.passes));
    if (basis > 0)
      check(table >= count.target_clocks * kSweepSamples,
            label + fmt(" covers the target at %.0f clocks per sample", count.target_clocks));
    check(table >= count.clocks && table - count.clocks < kSweepSamples,
          label + fmt(" lies within one sweep above the count of %.0f", count.clocks));
  }
}

// ============================================================================
// Register map
// ============================================================================
void test_register_map() {
  Bench bench;
  bool written = true;
  for (int j = 0; j < kHldEngMaxBasis; j++) written &= bench.write(kBasis + 4 * j, (uint32_t)(j + 1) & 0x3F);
  for (int t = 0; t < kHldDpdTerms; t++) written &= bench.write(kTermCfg + 4 * t, (uint32_t)(2 * t + 2) & 0x1E);
  check(written, "every ENG_BASIS and ENG_TERM_CFG write accepted");
  bool basis_ok = true, term_ok = true;
  for (int j = 0; j < kHldEngMaxBasis; j++) basis_ok &= bench.read(kBasis + 4 * j) == ((uint32_t)(j + 1) & 0x3F);
  for (int t = 0; t < kHldDpdTerms; t++) term_ok &= bench.read(kTermCfg + 4 * t) == ((uint32_t)(2 * t + 2) & 0x1E);
  check(basis_ok, "ENG_BASIS[0..31] read back apart from ENG_TERM_CFG");
  check(term_ok, "ENG_TERM_CFG[0..7] read back apart from ENG_BASIS");

  // Signed fields
  check(bench.read(0x0120) == 0xFFFFF600u, "ENG_NMSE_CEILING reset value reads sign-extended");
  bench.write(0x0120, 0x12345);
  check(bench.read(0x0120) == 0x2345u, "positive ENG_NMSE_CEILING reads as written");
  check(bench.read(path_reg(0, kMinSlack)) == 0x7Fu, "MIN_SLACK reset value");
  bench.write(kCoefStore + 4, 0x00800000);
  check(bench.read(kCoefStore + 4) == 0xFF800000u, "coefficient store reads sign-extended");
}

// ============================================================================
// Scheduling
// ============================================================================
void setup_monitor(Bench& bench, uint32_t slot_len) {
  bench.write(kSlotLen, slot_len);
  bench.write(kSettle, 16);
  bench.write(kObsOffset, 16);
  bench.write(kFaultLimit, 255);
}

void test_default_schedule() {
  Bench bench;
  for (int p = 0; p < 4; p++) bench.feed[p] = false;
  setup_monitor(bench, 3000);
  for (int p = 0; p < 4; p++) bench.write(path_reg(p, kMode), 1);
  bench.run_to_slot(1);
  uint32_t first = 0;
  bool sel_ok = true;
  int last_sel_slot = -1;
  while (bench.engine->slot_index() < 14) {
    uint32_t slot = bench.engine->slot_index();
    if ((int)slot != last_sel_slot && slot >= 2 && bench.engine->clock_in_slot() == HldEngineModel::kSelectClock) {
      last_sel_slot = (int)slot;
      sel_ok &= bench.engine->obs_path_sel() == (slot % 4);
    }
    bench.step();
  }
  check(sel_ok, "obs_path_sel follows the default phases");
  std::vector<int> order;
  for (const auto& job : bench.engine->jobs())
    if (job.slot >= 2 && job.slot < 14) {
      order.push_back(job.path);
      check(job.path == job.slot % 4, fmt("job of path %.0f dispatched in slot %.0f", job.path, job.slot));
      check(job.outcome == kHldOutCaptureGap, "an idle path ends its capture with a gap fault");
    }
  check(order.size() == 12, fmt("twelve jobs in twelve slots (got %.0f)", order.size()));
  for (int p = 0; p < 4; p++) check(bench.read(path_reg(p, kMissCount)) == 0, "no misses with default phases");
  first = bench.read(path_reg(0, kFaultCount));
  check(first >= 3, "gap faults counted");
  check((bench.read(path_reg(0, kJobStatus)) & 15) == kHldOutCaptureGap, "JOB_STATUS outcome is capture gap");
}

void test_edf() {
  // Ties go to the lowest path, and the last path runs out of slack
  {
    Bench bench;
    for (int p = 0; p < 4; p++) bench.feed[p] = false;
    setup_monitor(bench, 2000);
    for (int p = 0; p < 4; p++) bench.write(path_reg(p, kJobPhase), 10);
    for (int p = 0; p < 4; p++) bench.write(path_reg(p, kMode), 1);
    bench.run_to_slot(17);
    bench.run(100);
    std::vector<int> order;
    for (const auto& job : bench.engine->jobs())
      if (job.slot >= 10) order.push_back(job.path);
    check(order == std::vector<int>({0, 1, 2, 0, 1, 2}), "EDF tie order 0, 1, 2 and path 3 dropped");
    check(bench.read(path_reg(3, kMissCount)) == 2, fmt("two misses of path 3 (got %.0f)", bench.read(path_reg(3, kMissCount))));
    check(bench.read(path_reg(0, kMinSlack)) == 2 && bench.read(path_reg(1, kMinSlack)) == 1 &&
              bench.read(path_reg(2, kMinSlack)) == 0 && bench.read(path_reg(3, kMinSlack)) == 0xFFFFFFFFu,
          "MIN_SLACK 2, 1, 0, -1");
    check((bench.read(path_reg(3, kJobStatus)) & 15) == kHldOutDropped, "dropped outcome");
  }
  // Earliest deadline first
  {
    Bench bench;
    for (int p = 0; p < 4; p++) bench.feed[p] = false;
    setup_monitor(bench, 2000);
    const uint32_t deadline[4] = {5, 4, 4, 3};
    for (int p = 0; p < 4; p++) {
      bench.write(path_reg(p, kJobPhase), 10);
      bench.write(path_reg(p, kJobDeadline), deadline[p]);
      bench.write(path_reg(p, kJobPeriod), 8);
      bench.write(path_reg(p, kMode), 1);
    }
    bench.run_to_slot(15);
    std::vector<int> order;
    for (const auto& job : bench.engine->jobs())
      if (job.slot >= 10) order.push_back(job.path);
    check(order == std::vector<int>({3, 1, 2, 0}), "EDF order 3, 1, 2, 0");
    for (int p = 0; p < 4; p++) check(bench.read(path_reg(p, kMissCount)) == 0, "no misses when every slack holds");
  }
}

// A period of 0 releases in the phase slot alone. Paths 2 and 3 get it while
// they run, in the middle of slots 6 and 7, so it rules the releases from
// slots 8 and 9 on, and path 3 gets phase 11 with it.
void test_period_zero() {
  Bench bench;
  for (int p = 0; p < 4; p++) bench.feed[p] = false;
  setup_monitor(bench, 2000);
  bench.engine->set_engine_reset(true);
  const uint32_t period[4] = {0, 0, 4, 4};
  const uint32_t phase[4] = {0, 3, 1, 2};
  for (int p = 0; p < 4; p++) {
    bench.write(path_reg(p, kJobPeriod), period[p]);
    bench.write(path_reg(p, kJobPhase), phase[p]);
    bench.write(path_reg(p, kMode), 1);
  }
  bench.run(100);
  bench.engine->set_engine_reset(false);

  bench.run_to_slot(6);
  bench.run(1000);
  bench.write(path_reg(2, kJobPeriod), 0);
  bench.run_to_slot(7);
  bench.run(1000);
  bench.write(path_reg(3, kJobPeriod), 0);
  bench.write(path_reg(3, kJobPhase), 11);
  bench.run_to_slot(16);
  bench.run(100);

  const std::vector<std::vector<int>> expected = {{0}, {3}, {1, 5}, {2, 6, 11}};
  for (int p = 0; p < 4; p++) {
    std::vector<int> slots;
    for (const auto& job : bench.engine->jobs())
      if (job.path == p && job.slot >= 0) slots.push_back(job.slot);
    std::string text;
    for (int slot : slots) text += fmt(" %.0f", slot);
    check(slots == expected[(size_t)p], fmt("path %.0f dispatched in its release slots only,", p) + text);
    check(bench.read(path_reg(p, kMissCount)) == 0, fmt("no miss of path %.0f with a period of 0", p));
  }
}

// ============================================================================
// Starting vector, engine reset, drops and the swap hold
// ============================================================================
const uint32_t kCtrlSwapReq   = 0x008;
const uint32_t kCaptureIndex  = 0x24;
const uint32_t kSwapIndexReg  = 0x018;
const uint32_t kEngStatus     = 0x0134;

void setup_basis(Bench& bench, int count, int path) {
  bench.write(kNumBasis, (uint32_t)count);
  for (int j = 0; j < count; j++) bench.write(kBasis + 4 * j, (uint32_t)(j & 7) << 3);
  bench.write(kCoefStore + 0x100 * path, 65536);
}

void test_starting_vector_select() {
  Bench bench(0.25);
  bench.write(kSlotLen, work_slot(4));
  bench.write(kObsOffset, 16);
  setup_basis(bench, 4, 1);
  bench.write(path_reg(1, kMode), 2);

  // slot 1 loads the starting vector of path 1, slot 5 captures it
  bench.run_to_slot(1);
  bool kept = true;
  while (bench.engine->slot_index() < 2) {
    kept &= bench.engine->obs_path_sel() == 0;
    bench.step();
  }
  check(kept, "obs_path_sel keeps its value in the slot of the starting-vector job");
  bench.run_to_slot(5);
  bench.run(HldEngineModel::kCaptureClock);
  check(bench.engine->obs_path_sel() == 0, "obs_path_sel keeps its value up to clock 5 of the capture slot");
  bench.step();
  check(bench.engine->obs_path_sel() == 1, "obs_path_sel shows path 1 from clock 6 of its first capture slot");

  // Hr and LAST_NMSE of the capture, from the next boundary on
  bench.run_to_slot(6);
  const HldEngineModel::CaptureData& last = bench.engine->last_capture();
  uint32_t bin = (bench.read(kEngStatus) >> 8) & 63;
  check(last.path == 1 && (int)bin == hld_eng_highest_bin(last.u) && bin > 0,
        fmt("ENG_STATUS highest bin %.0f is Hr of the capture", bin));
  check(bench.read(path_reg(1, kLastNmse)) != 0, "LAST_NMSE set by the reference capture");
}

void test_engine_reset_schedule() {
  Bench bench;
  for (int p = 0; p < 4; p++) bench.feed[p] = false;
  setup_monitor(bench, 2000);
  bench.engine->set_engine_reset(true);
  bench.write(path_reg(0, kJobDeadline), 1);
  bench.write(path_reg(0, kMode), 1);
  setup_basis(bench, 4, 1);
  bench.write(path_reg(1, kJobPeriod), 1);
  bench.write(path_reg(1, kJobPhase), 0);
  bench.write(path_reg(1, kMode), 2);
  bench.run(200);
  check(bench.read(path_reg(0, kMissCount)) == 0 && bench.engine->jobs().empty(), "no job released during the engine reset");
  bench.engine->set_engine_reset(false);

  // path 0 has slack -1 at every release, path 1 is released while its last job runs
  bench.run_to_slot(1);
  check(bench.read(path_reg(0, kMissCount)) == 1, fmt("one drop of path 0 in slot 0 (got %.0f)", bench.read(path_reg(0, kMissCount))));
  bench.run_to_slot(10);
  bench.run(100);
  check(bench.read(path_reg(0, kMissCount)) == 3, fmt("three drops of path 0 by slot 9 (got %.0f)", bench.read(path_reg(0, kMissCount))));
  check(bench.read(path_reg(0, kMinSlack)) == 0xFFFFFFFFu, "MIN_SLACK of path 0 is -1");
  int dropped = 0, late = 0;
  for (const auto& job : bench.engine->jobs()) {
    if (job.path != 1) continue;
    if (job.outcome == kHldOutDropped) dropped++;
    if (job.missed) late++;
  }
  check(dropped > 0 && bench.read(path_reg(1, kMissCount)) == (uint32_t)(dropped + late),
        fmt("path 1 misses %.0f count each of %.0f dropped and %.0f late jobs once", bench.read(path_reg(1, kMissCount)),
            dropped, late));
}

// ----------------------------------------------------------------------------
// Swap hold
// ----------------------------------------------------------------------------
const uint32_t kCtrlBoundaryPeriod = 0x00C;
const uint32_t kTxPowerMin         = 0x0130;
const uint32_t kObsPowerMin        = 0x0124;
const uint32_t kSwapObsOffset      = 40;
const uint32_t kCorrMin            = 0x012C;

// MONITOR path 0 with its capture in slot 3 and a boundary on every beat
void setup_swap(Bench& bench) {
  bench.write(kSlotLen, monitor_slot());
  bench.write(kSettle, 64);
  bench.write(kObsOffset, kSwapObsOffset);
  bench.write(path_reg(0, kJobPeriod), 3);
  bench.write(path_reg(0, kJobDeadline), 3);
  bench.write(path_reg(0, kMode), 1);
  bench.path[0].reg_write(kCtrlBoundaryPeriod, 1);
  // the correlation of this bench's captures sits near the reset floor
  bench.write(kCorrMin, 0x2000);
}

bool request_swap(Bench& bench) { return bench.path[0].reg_write(kCtrlSwapReq, 1); }

uint32_t swap_index(Bench& bench) {
  uint32_t value = 0;
  bench.path[0].reg_read(kSwapIndexReg, &value);
  return value;
}

bool capture_busy(Bench& bench) { return (bench.read(kEngStatus) & (1u << 2)) != 0; }

int job_outcome(Bench& bench) { return (int)(bench.read(path_reg(0, kJobStatus)) & 15); }

// Steps to the clock whose engine step ends the capture, and returns the beat index at the tap then
uint32_t step_to_capture_end(Bench& bench) {
  while (!capture_busy(bench)) bench.step();
  while (capture_busy(bench)) bench.step();
  return bench.path[0].tap().index;
}

// Checks that fire in one clock rank as capture gap, no signal, feedback loss, saturation. With settling
// and ENG_OBS_OFFSET at 0 the first transmit and observed segments both end in clock 6 + 255, inside a
// long slot and in clock L - 3 of a slot of 264 clocks, where the job ends in clock 7 of the next slot. The
// one job of path 0 is dispatched in slot 3.
void test_same_clock_rank() {
  struct Rank {
    const char* name;
    bool quiet;
    bool low;
    bool hot;
    int outcome;
  };
  const Rank ranks[3] = {{"no signal and feedback loss", true, true, false, kHldOutNoSignal},
                         {"no signal and saturation", true, false, true, kHldOutNoSignal},
                         {"feedback loss and saturation", false, true, true, kHldOutFeedback}};
  const uint32_t segment_end = HldEngineModel::kSelectClock + 255;
  for (uint32_t slot_len : {monitor_slot(), segment_end + 3}) {
    for (const Rank& rank : ranks) {
      Bench bench(0.25);
      setup_swap(bench);
      bench.write(kSlotLen, slot_len);
      bench.write(kSettle, 0);
      bench.write(kObsOffset, 0);
      if (rank.quiet) bench.write(kTxPowerMin, 0xFFFF);
      if (rank.low) bench.write(kObsPowerMin, 0xFFFF);
      if (rank.hot) bench.receiver.feedback *= 20.0;
      bench.run_to_slot(5);
      const std::string tag = std::string(rank.name) + fmt(", slot of %.0f clocks", slot_len);
      check(job_outcome(bench) == rank.outcome,
            tag + fmt(": outcome %.0f, %.0f expected", job_outcome(bench), rank.outcome));
      check(bench.engine->capture_end_clock() == segment_end,
            tag + fmt(": capture ends in clock %.0f, %.0f expected", bench.engine->capture_end_clock(), segment_end));
      const uint32_t faults = bench.read(path_reg(0, kFaultCount));
      check(faults == (hld_eng_outcome_is_fault(rank.outcome) ? 1u : 0u), tag + fmt(": FAULT_COUNT %.0f", faults));
    }
  }
}

void test_swap_hold() {
  // A request held through a good capture is handed over kHandOverDelay clocks after the last observed
  // beat, ENG_OBS_OFFSET + 2047 clocks after the first transmit beat, and is armed from the clock after the
  // hand-over. With one beat a clock and a boundary on every beat the swap beat is
  // 2048 + ENG_OBS_OFFSET + kHandOverDelay beats after CAPTURE_INDEX.
  const uint32_t hand_over = HldEngineModel::kHandOverDelay;
  const uint32_t request_clock[2] = {30, 1000};
  for (int k = 0; k < 2; k++) {
    Bench bench(0.25);
    setup_swap(bench);
    bench.run_to_slot(3);
    bench.run(request_clock[k]);
    check(request_swap(bench), "SWAP_REQ in MONITOR accepted");
    bench.run(2);
    check(request_swap(bench), "second SWAP_REQ accepted while the first is held");
    bench.run_to_slot(4);
    uint32_t capture = bench.read(path_reg(0, kCaptureIndex));
    check(job_outcome(bench) == kHldOutCommitted, fmt("good MONITOR capture (outcome %.0f)", job_outcome(bench)));
    check(swap_index(bench) - capture == kSwapObsOffset + kHldEngBeats + hand_over,
          fmt("swap beat %.0f after the capture start, ENG_OBS_OFFSET plus %.0f expected",
              swap_index(bench) - capture, kHldEngBeats + hand_over));
    check(!bench.path[0].swap_armed() && !bench.path[0].swap_held(), "both requests merged into one swap");
  }

  // A failing check acts at the end of the first segment, beat 255 of its window
  struct CheckEnd {
    const char* name;
    int outcome;
    uint32_t beats;
  };
  const CheckEnd ends[3] = {
      {"no signal", kHldOutNoSignal, 255 + hand_over + 1},
      {"feedback loss", kHldOutFeedback, kSwapObsOffset + 255 + hand_over + 1},
      {"saturation", kHldOutSaturation, kSwapObsOffset + 255 + hand_over + 1},
  };
  for (const CheckEnd& end : ends) {
    Bench bench(0.25);
    setup_swap(bench);
    if (end.outcome == kHldOutNoSignal) bench.write(kTxPowerMin, 0xFFFF);
    if (end.outcome == kHldOutFeedback) bench.write(kObsPowerMin, 0xFFFF);
    if (end.outcome == kHldOutSaturation) bench.receiver.feedback *= 20.0;
    bench.run_to_slot(3);
    bench.run(30);
    check(request_swap(bench), std::string("SWAP_REQ accepted before the ") + end.name + " end");
    bench.run_to_slot(4);
    uint32_t capture = bench.read(path_reg(0, kCaptureIndex));
    check(job_outcome(bench) == end.outcome, std::string(end.name) + fmt(" outcome (got %.0f)", job_outcome(bench)));
    check(swap_index(bench) - capture == end.beats,
          std::string(end.name) +
              fmt(": swap beat %.0f after the capture start, %.0f expected", swap_index(bench) - capture, end.beats));
  }

  // Capture gap: the first empty beat at the tap ends the capture
  {
    Bench bench(0.25);
    setup_swap(bench);
    bench.run_to_slot(3);
    bench.run(30);
    check(request_swap(bench), "SWAP_REQ accepted before the capture gap");
    while (!capture_busy(bench) || bench.engine->capture_start_clock() < 0) bench.step();
    bench.run(500);
    bench.feed[0] = false;
    uint32_t gap = 0;
    for (;;) {
      bench.step();
      const HldTap& tap = bench.path[0].tap();
      if (tap.adv && !tap.real) {
        gap = tap.index;
        break;
      }
    }
    bench.run_to_slot(4);
    check(job_outcome(bench) == kHldOutCaptureGap, "capture gap outcome");
    check(swap_index(bench) == gap + hand_over + 1,
          fmt("capture gap: swap beat %.0f after the gap beat, %.0f expected", swap_index(bench) - gap,
              hand_over + 1));
  }

  // A request performed just after the capture end is still held until the hand-over
  {
    Bench bench(0.25);
    setup_swap(bench);
    bench.run_to_slot(3);
    uint32_t last = step_to_capture_end(bench);
    check(request_swap(bench), "SWAP_REQ accepted after the capture end");
    bench.run(20);
    check(swap_index(bench) == last + hand_over + 1,
          fmt("request after the end: swap beat %.0f after the last beat, %.0f expected", swap_index(bench) - last,
              hand_over + 1));
  }

  // Abort at the slot end: the settle count is never reached and the hand-over is clock 2 of the next slot
  const uint32_t abort_beats = HldEngineModel::kAbortHandOver + 2;
  {
    Bench bench(0.25);
    setup_swap(bench);
    bench.write(kSlotLen, 2000);
    bench.write(kSettle, 2048);
    bench.run_to_slot(3);
    bench.run(30);
    check(request_swap(bench), "SWAP_REQ accepted while the capture settles");
    bench.run_to_slot(4);
    uint32_t last = bench.path[0].tap().index;
    bench.run(10);
    check(job_outcome(bench) == kHldOutOverrun, "capture that never starts is an overrun");
    check(swap_index(bench) == last + abort_beats, fmt("abort: swap beat %.0f after the last beat of the slot, %.0f expected",
                                                       swap_index(bench) - last, abort_beats));
  }

  // Abort with a period of one slot: the hand-over comes before the next capture of the path holds again.
  // The cut capture ends its job in clock 7, so the release of slot 4 is dropped and slot 5 captures.
  // JOB_PERIOD is written in clock 0 of slot 3, before its clock 3, so that it rules the release of slot 4.
  {
    Bench bench(0.25);
    setup_swap(bench);
    bench.write(kSlotLen, 2000);
    bench.write(kSettle, 2048);
    bench.run_to_slot(3);
    bench.write(path_reg(0, kJobPeriod), 1);
    bench.run(29);
    check(request_swap(bench), "SWAP_REQ accepted while the capture settles");
    bench.write(kSlotLen, 8000);
    bench.run_to_slot(4);
    uint32_t last = bench.path[0].tap().index;
    bench.write(kSettle, 64);
    bench.run(10);
    check(swap_index(bench) == last + abort_beats && !bench.path[0].swap_held(),
          fmt("abort: swap beat %.0f after the last beat of the slot, %.0f expected", swap_index(bench) - last,
              abort_beats));
    bench.run_to_slot(6);
    bool dispatched = false, dropped = false, early = false;
    for (const auto& job : bench.engine->jobs()) {
      if (job.path != 0) continue;
      dispatched |= job.slot == 5;
      early |= job.slot == 4;
      dropped |= job.release == 4 && job.outcome == kHldOutDropped;
    }
    check(dispatched && bench.read(path_reg(0, kCaptureIndex)) > swap_index(bench), "next capture after the swap beat");
    check(dropped && !early, "release of the slot of the cut capture's end dropped");
  }

  // Engine reset during the capture
  {
    Bench bench(0.25);
    setup_swap(bench);
    bench.run_to_slot(3);
    bench.run(30);
    check(request_swap(bench), "SWAP_REQ accepted before the engine reset");
    bench.run(1000);
    check(capture_busy(bench) && swap_index(bench) == 0, "capture running and the request held");
    bench.engine->set_engine_reset(true);
    bench.step();
    uint32_t reset = bench.path[0].tap().index;
    bench.run(20);
    bench.engine->set_engine_reset(false);
    bench.run(10);
    check(swap_index(bench) == reset + 2, fmt("engine reset: swap beat %.0f after the reset clock, 2 expected",
                                              swap_index(bench) - reset));
  }

  // A request in clock 5 reaches the path and the capture waits for its swap beat, one in clock 6 is held
  const uint32_t kCtrlBoundaryOffset = 0x010;
  for (uint32_t request = HldEngineModel::kCaptureClock; request <= HldEngineModel::kSelectClock; request++) {
    Bench bench(0.25);
    setup_swap(bench);
    bench.path[0].reg_write(kCtrlBoundaryOffset, 300);
    bench.run_to_slot(3);
    bench.path[0].reg_write(kCtrlBoundaryPeriod, 1000);
    bench.run(request);
    check(request_swap(bench), fmt("SWAP_REQ in clock %.0f accepted", request));
    bench.step();
    uint32_t settled = 0;
    while (bench.engine->clock_in_slot() <= HldEngineModel::kSelectClock + 64) {
      settled = bench.path[0].tap().index;
      bench.step();
    }
    bench.run_to_slot(4);
    uint32_t capture = bench.read(path_reg(0, kCaptureIndex));
    if (request == HldEngineModel::kCaptureClock) {
      check(swap_index(bench) != 0 && capture == swap_index(bench) + 1,
            fmt("request in clock 5: capture %.0f beats after the swap beat, 1 expected", capture - swap_index(bench)));
    } else {
      check(capture == settled + 1, fmt("request in clock 6: capture %.0f beats after the settle end, 1 expected",
                                        capture - settled));
      check(swap_index(bench) == 0 || swap_index(bench) > capture + kHldEngBeats, "request in clock 6 held past the capture");
    }
  }
}

// ----------------------------------------------------------------------------
// Mode change at the slot boundary
// ----------------------------------------------------------------------------
const uint32_t kLutEntry = 0x800;

enum ModeWrite { kWriteSwap = 0, kWriteLut, kWriteStore };

// Path 0 without releases and with a boundary on every beat. The change is written in slot 1 and is due
// in clock 1 of slot 2, where the bench stops.
void setup_mode_change(Bench& bench, uint32_t from, uint32_t to) {
  bench.write(kSlotLen, 2000);
  bench.write(path_reg(0, kJobPhase), 200);
  bench.write(kCoefStore, 65536);
  bench.path[0].reg_write(kCtrlBoundaryPeriod, 1);
  bench.write(path_reg(0, kMode), from);
  bench.run_to_slot(1);
  bench.run(100);
  bench.write(path_reg(0, kMode), to);
  bench.run_to_slot(2);
}

bool mode_write(Bench& bench, ModeWrite kind) {
  bool ok = false;
  if (kind == kWriteSwap) ok = request_swap(bench);
  if (kind == kWriteLut) ok = bench.path[0].reg_write(kLutEntry, 5);
  if (kind == kWriteStore) ok = bench.engine->reg_write(kCoefStore, 40000);
  bench.step();
  return ok;
}

void test_mode_change() {
  const char* const names[3] = {"SWAP_REQ", "inactive bank write", "coefficient store write"};

  // A request of clock 0 is armed in clock 1 and holds the change back one slot. Writes of clock 1 and
  // later are judged by ADAPT.
  for (uint32_t from : {0u, 1u}) {
    for (int kind = kWriteSwap; kind <= kWriteStore; kind++) {
      for (uint32_t clock = 0; clock <= 2; clock++) {
        Bench bench(0.25);
        setup_mode_change(bench, from, 2);
        bench.run(clock);
        bool ok = mode_write(bench, (ModeWrite)kind);
        std::string tag = fmt("change from %.0f to ADAPT, ", from) + names[kind] + fmt(" in clock %.0f", clock);
        check(ok == (clock == 0), tag + (ok ? " accepted" : " refused"));
        bench.run(20);
        bool held_back = kind == kWriteSwap && clock == 0;
        check(bench.engine->effective_mode(0) == (held_back ? (int)from : 2),
              tag + fmt(": mode %.0f in slot 2", bench.engine->effective_mode(0)));
        bench.run_to_slot(3);
        bench.run(20);
        check(bench.engine->effective_mode(0) == 2, tag + ": ADAPT in slot 3");
      }
    }
  }

  // Leaving ADAPT, the writes of clock 1 are judged by the new mode
  for (int kind = kWriteSwap; kind <= kWriteStore; kind++) {
    for (uint32_t clock = 0; clock <= 2; clock++) {
      Bench bench(0.25);
      setup_mode_change(bench, 2, 1);
      bench.run(clock);
      uint32_t before = swap_index(bench);
      bool ok = mode_write(bench, (ModeWrite)kind);
      std::string tag = std::string("change from ADAPT to MONITOR, ") + names[kind] + fmt(" in clock %.0f", clock);
      check(ok == (clock >= 1), tag + (ok ? " accepted" : " refused"));
      bench.run(20);
      check(bench.engine->effective_mode(0) == 1, tag + ": MONITOR in slot 2");
      if (kind == kWriteSwap) check((swap_index(bench) != before) == ok, tag + ": swap taken only when accepted");
    }
  }

  // A request held by a MONITOR capture holds the change back until its swap has been taken. The
  // capture never settles, so the hand-over is clock 2 of the next slot, and the job counts as in capture
  // at that boundary, so the change waits one slot with or without a request.
  for (bool request : {true, false}) {
    Bench bench(0.25);
    setup_swap(bench);
    bench.write(kSlotLen, 2000);
    bench.write(kSettle, 2048);
    bench.run_to_slot(3);
    bench.run(30);
    if (request) check(request_swap(bench), "SWAP_REQ held by the capture");
    bench.write(path_reg(0, kMode), 2);
    bench.run_to_slot(4);
    bench.run(20);
    std::string tag = request ? "held request" : "hold without a request";
    check(bench.engine->effective_mode(0) == 1,
          tag + fmt(": mode %.0f in the slot of the hand-over", bench.engine->effective_mode(0)));
    if (request) check(swap_index(bench) != 0 && !bench.path[0].swap_armed(), tag + ": swap taken after the hand-over");
    bench.run_to_slot(5);
    bench.run(20);
    check(bench.engine->effective_mode(0) == 2, tag + ": ADAPT in the slot after the swap");
  }
}

// ============================================================================
// Closed loop
// ============================================================================
struct LoopResult {
  double aclr_before = 0.0;
  double aclr_after = 0.0;
  double nmse_fixed = 0.0;
  double nmse_double = 0.0;
  int commits = 0;
  int rollbacks = 0;
  int faults = 0;
  uint32_t max_refresh = 0;
};

const int kTerms = 3;
const int kPowers[kTerms] = {7, 4, 3};

HldEngBasis loop_basis() {
  HldEngBasis basis;
  int j = 0;
  for (int t = 0; t < kTerms; t++) {
    basis.sig_delay[t] = t;
    basis.env_delay[t] = t;
    for (int p = 0; p < kPowers[t]; p++) {
      basis.term[j] = t;
      basis.power[j] = p;
      j++;
    }
  }
  basis.count = j;
  return basis;
}

double measure_aclr(Bench& bench, int clocks) {
  bench.dac.clear();
  bench.record_dac = true;
  bench.run(clocks);
  bench.record_dac = false;
  std::vector<HldCx> out = bench.pa[0]->run(bench.dac);
  // main channel 90 MHz wide, adjacent channel 100 MHz away at 737.28 MHz
  return hld_aclr_db(out, 45.0 / 737.28, 55.0 / 737.28, 145.0 / 737.28);
}

// Normal equations and their solution, in the text format of check_lstsq.py
void dump_normal(const char* file, const HldEngNormal& normal, uint32_t lambda) {
  FILE* out = std::fopen(file, "w");
  if (!out) {
    check(false, std::string("cannot write ") + file);
    return;
  }
  HldEngSolve solve = hld_eng_solve(normal, lambda);
  std::fprintf(out, "count %d\nlambda %u\n", normal.count, lambda);
  int k = 0;
  for (const HldEngEntry& e : normal.a)
    std::fprintf(out, "entry %d %lld %lld %d\n", k++, (long long)e.re, (long long)e.im, e.exp);
  for (const HldEngEntry& e : normal.b)
    std::fprintf(out, "entry %d %lld %lld %d\n", k++, (long long)e.re, (long long)e.im, e.exp);
  for (size_t j = 0; j < solve.cn.size(); j++) std::fprintf(out, "cn %zu %d %d\n", j, solve.cn[j].re, solve.cn[j].im);
  std::fclose(out);
}

const char* g_dump = nullptr;

void test_closed_loop(int iterations) {
  const uint32_t lambda = 2;
  Bench bench;
  HldEngBasis basis = loop_basis();
  const uint32_t slot_len = work_slot(basis.count);

  bench.write(kSlotLen, slot_len);
  bench.write(kSettle, 256);
  bench.write(kObsOffset, 16);
  bench.write(kNumBasis, basis.count);
  bench.write(kLambda, lambda);
  for (int t = 0; t < kTerms; t++) bench.write(kTermCfg + 4 * t, (basis.sig_delay[t] << 1) | (basis.env_delay[t] << 3));
  for (int j = 0; j < basis.count; j++) bench.write(kBasis + 4 * j, basis.term[j] | (basis.power[j] << 3));
  for (int p = 0; p < 4; p++) {
    bench.write(kCoefStore + 0x100 * p, 65536);
    bench.write(path_reg(p, kGainRef), 0);
  }

  LoopResult result;
  bench.run(20000);
  result.aclr_before = measure_aclr(bench, 60000);

  // One period of the actuator input of path 0, for the double loop
  const int period = (int)bench.stimulus[0].size();
  bench.record_all = true;
  bench.run(period);
  bench.record_all = false;
  const std::vector<HldCx> u_period = bench.taps_all[0];
  const std::vector<uint32_t> index_period = bench.index_all[0];

  for (int p = 0; p < 4; p++) bench.write(path_reg(p, kMode), 2);
  uint32_t start = bench.engine->slot_index();
  uint32_t last_complete[4] = {0, 0, 0, 0};
  uint32_t last_slot_seen[4] = {start, start, start, start};
  uint32_t refresh_max = 0;
  uint32_t stop = start + 4 * (uint32_t)iterations + 6;
  while (bench.engine->slot_index() < stop) {
    bench.step();
    for (int p = 0; p < 4; p++) {
      uint32_t count = 0;
      bench.engine->reg_read(path_reg(p, kComplete), &count);
      if (count != last_complete[p]) {
        last_complete[p] = count;
        uint32_t slot = bench.engine->slot_index();
        if (count > 2) refresh_max = std::max(refresh_max, slot - last_slot_seen[p]);
        last_slot_seen[p] = slot;
      }
    }
  }
  result.max_refresh = refresh_max;
  if (g_dump) dump_normal(g_dump, bench.engine->last_normal(), lambda);

  for (const auto& job : bench.engine->jobs()) {
    if (getenv("HLD_ENGINE_TRACE"))
      std::printf("job path %d slot %d kind %d outcome %d nmse %.2f delay %.3f bin %d gain 0x%04X\n", job.path, job.slot,
                  job.kind, job.outcome, job.nmse / 256.0, job.delay / 32.0, job.highest_bin, job.gain_ref);
    if (job.outcome == kHldOutCommitted) result.commits++;
    if (job.outcome == kHldOutRolledBack) result.rollbacks++;
    if (hld_eng_outcome_is_fault(job.outcome)) result.faults++;
  }
  result.aclr_after = measure_aclr(bench, 60000);

  // Double-precision loop on the same actuator input and PA
  HldEngineDoubleConfig config;
  config.basis = basis;
  config.mu = 1.0;
  config.lambda = lambda / 65536.0;
  HldEngineDouble reference(config);
  std::vector<HldCx> start_vector(basis.count, 0.0);
  start_vector[0] = 1.0;
  reference.set_applied(start_vector, 63);
  // Same transmit windows as the fixed loop's captures of path 0
  const HldPaPath& pa0 = *bench.pa[0];
  std::vector<double> nmse_fixed_list, nmse_double_list;
  for (const auto& job : bench.engine->jobs())
    if (job.path == 0 && job.captured && job.kind == HldEngineModel::kAdapt) nmse_fixed_list.push_back(job.nmse / 256.0);
  // The windows are cut from the periodic record, so the PA and the loop delay see their history
  std::vector<uint32_t> starts;
  for (const auto& job : bench.engine->jobs())
    if (job.path == 0 && job.captured && job.kind == HldEngineModel::kAdapt) starts.push_back(job.capture_index);
  const int length = (int)u_period.size();
  bool periodic = length == 2 * period;
  for (int b = 1; b < period && periodic; b++) periodic = index_period[b] == index_period[0] + (uint32_t)b;
  check(periodic, "one period of path 0 recorded for the double loop");
  std::vector<HldCx> twice(u_period);
  twice.insert(twice.end(), u_period.begin(), u_period.end());
  const HldCx rotate = std::polar(bench.receiver.feedback, bench.receiver.mixer_phase);
  for (size_t k = 0; k < starts.size() && periodic; k++) {
    std::vector<HldCx> x = reference.actuate(twice, reference.applied(), reference.applied_bin());
    for (HldCx& v : x)
      v = HldCx(std::max(-1.0, std::min(32767.0 / 32768, v.real())), std::max(-1.0, std::min(32767.0 / 32768, v.imag())));
    std::vector<HldCx> full = pa0.delay_block(pa0.run(x));
    int begin = 2 * (int)((starts[k] - index_period[0]) % (uint32_t)period);
    std::vector<HldCx> u(kHldEngSamples), y(kHldEngSamples);
    for (int n = 0; n < kHldEngSamples; n++) {
      u[n] = u_period[(begin + n) % length];
      y[n] = full[length + (begin + n - 4 + length) % length] * rotate;
    }
    HldEngineDoubleStep step = reference.step(u, y);
    if (!step.aligned || !step.solved) {
      check(false, fmt("double loop step %.0f aligned %.0f solved %.0f", k, step.aligned, step.solved));
      break;
    }
    nmse_double_list.push_back(step.nmse_db);
    if (getenv("HLD_ENGINE_TRACE"))
      std::printf("double step %zu nmse %.2f delay %.3f bin %d gain %.4f\n", k, step.nmse_db, step.delay, step.highest_bin,
                  std::abs(step.gain));
  }
  // Mean from the third capture on, in linear terms
  auto tail_mean = [](const std::vector<double>& list) {
    double sum = 0.0;
    int used = 0;
    for (size_t k = 2; k < list.size(); k++, used++) sum += std::pow(10.0, list[k] / 10.0);
    return used ? 10.0 * std::log10(sum / used) : 0.0;
  };
  check(nmse_fixed_list.size() == nmse_double_list.size() && nmse_fixed_list.size() >= 4,
        fmt("both loops judged every capture (%.0f fixed, %.0f double)", (double)nmse_fixed_list.size(),
            (double)nmse_double_list.size()));
  result.nmse_fixed = tail_mean(nmse_fixed_list);
  result.nmse_double = tail_mean(nmse_double_list);

  std::printf("closed loop: %d iterations, ACLR %.1f dB before, %.1f dB after, improvement %.1f dB\n", iterations,
              result.aclr_before, result.aclr_after, result.aclr_before - result.aclr_after);
  std::printf("closed loop: NMSE fixed %.2f dB, double %.2f dB, commits %d, rollbacks %d, faults %d\n",
              result.nmse_fixed, result.nmse_double, result.commits, result.rollbacks, result.faults);
  std::printf("closed loop: longest refresh interval %u slots of %u clocks (%.3f ms)\n", result.max_refresh, slot_len,
              result.max_refresh * slot_len / 368640.0);
  for (int p = 0; p < 4; p++)
    std::printf("closed loop: path %d LAST_NMSE %.2f dB, GAIN_REF 0x%04X, faults %u, misses %u\n", p,
                (int16_t)(bench.read(path_reg(p, kLastNmse)) & 0xFFFF) / 256.0, bench.read(path_reg(p, kGainRef)),
                bench.read(path_reg(p, kFaultCount)), bench.read(path_reg(p, kMissCount)));

  check(result.aclr_before - result.aclr_after >= 15.0,
        fmt("closed_loop_aclr: ACLR improvement %.1f dB, at least 15", result.aclr_before - result.aclr_after));
  check(result.nmse_fixed - result.nmse_double <= 1.0,
        fmt("closed_loop_nmse: fixed NMSE %.2f dB within 1 dB of double %.2f dB", result.nmse_fixed, result.nmse_double));
  check(result.faults == result.rollbacks, "no faults other than roll-backs in the healthy loop");
  for (int p = 0; p < 4; p++) check(bench.read(path_reg(p, kMissCount)) == 0, fmt("no misses on path %.0f", p));
  // 2 ms at 368.64 MHz
  check(result.max_refresh * (double)slot_len <= 2e-3 * 368.64e6, "every path refreshed within 2 ms");
}

// ============================================================================
// Capture start
// ============================================================================
struct StartRun {
  uint32_t index = 0;
  int64_t start_clock = -1;
  uint32_t tap_index = 0;
  int32_t nmse = 0;
  std::vector<uint32_t> window;
};

// Path 0 in ADAPT: the start vector loads in slot 4 and slot 8 captures
StartRun run_capture_start(uint32_t settle) {
  const uint32_t capture_slot = 8;
  Bench bench;
  HldEngBasis basis = loop_basis();
  bench.write(kSlotLen, work_slot(basis.count));
  bench.write(kSettle, settle);
  bench.write(kObsOffset, 16);
  bench.write(kNumBasis, basis.count);
  for (int t = 0; t < kTerms; t++) bench.write(kTermCfg + 4 * t, (basis.sig_delay[t] << 1) | (basis.env_delay[t] << 3));
  for (int j = 0; j < basis.count; j++) bench.write(kBasis + 4 * j, basis.term[j] | (basis.power[j] << 3));
  bench.write(kCoefStore, 65536);
  bench.write(path_reg(0, kGainRef), 0);
  bench.write(path_reg(0, kMode), 2);

  StartRun run;
  bench.run_to_slot(capture_slot);
  HldEngineModel& engine = *bench.engine;
  while (engine.slot_index() == capture_slot) {
    int64_t clock = engine.clock_in_slot();
    bench.step();
    if (engine.capture_start_clock() == clock) run.tap_index = bench.path[0].tap().index;
    if (engine.capture_start_clock() >= 0) run.start_clock = engine.capture_start_clock();
  }

  run.index = bench.read(path_reg(0, 0x24));
  run.nmse = (int32_t)bench.read(path_reg(0, kLastNmse));
  int entries = basis.count * (basis.count + 1) / 2 + basis.count;
  for (int k = 0; k < entries; k++)
    for (uint32_t field = 0; field < 12; field += 4) run.window.push_back(bench.read(0x8000 + 16 * k + field));
  return run;
}

void test_capture_start() {
  // Every observed beat is valid, so the first transmit clock is ENG_SETTLE clocks after clock 6
  const uint32_t settle = 256;
  StartRun own = run_capture_start(settle);
  StartRun late = run_capture_start(settle + 6);
  check(own.start_clock == HldEngineModel::kSelectClock + settle,
        fmt("capture starts in slot clock %.0f, %.0f expected", own.start_clock, HldEngineModel::kSelectClock + settle));
  check(own.index == own.tap_index, "CAPTURE_INDEX is the beat at the actuator input in the first transmit clock");
  check(late.start_clock == own.start_clock + 6, fmt("six more settle beats start 6 clocks later (%.0f, %.0f)",
                                                     own.start_clock, late.start_clock));
  check(late.index == own.index + 6, fmt("beats advance every clock (index %.0f, %.0f)", own.index, late.index));
  check(!own.window.empty() && own.window != late.window, "a 6-clock shift changes the normal equations");

  // MONITOR job without a fault
  Bench monitor;
  monitor.write(kSlotLen, monitor_slot());
  monitor.write(kObsOffset, 16);
  monitor.write(path_reg(0, kMode), 1);
  monitor.run_to_slot(6);
  int monitored = 0;
  for (const auto& job : monitor.engine->jobs())
    if (job.path == 0 && job.captured) {
      monitored++;
      check(job.outcome == kHldOutCommitted, fmt("MONITOR job in slot %.0f reports committed", job.slot));
    }
  check(monitored >= 1 && (monitor.read(path_reg(0, kJobStatus)) & 15) == kHldOutCommitted,
        "JOB_STATUS of a MONITOR path is committed");
}

// ============================================================================
// Linearization study
// ============================================================================
// Block loop of one path: the captures are cut from a periodic record, the
// actuator runs over the whole record with the set applied, and the stages
// of the engine are taken in fixed point from the first up to stage_fixed.
enum StudyStage {
  kStageDouble      = 0,
  kStageDelay       = 1,
  kStageFilter      = 2,
  kStageGain        = 3,
  kStageAccumulate  = 4,
  kStageEquilibrate = 5,
  kStageCholesky    = 6,
  kStageConvert     = 7,
};

const char* const kStageNames[8] = {
    "double precision, own held delay", "delay estimate (1/32 sample, held)", "fractional-delay filter",
    "gain CORDIC and error",            "accumulator, block floating point",  "equilibration and regularization",
    "Cholesky and substitution",        "conversion, LUT and actuator rounding"};

struct StudyConfig {
  int path = 0;
  int point = kHldPaMild;
  double rms = 0.244;
  double band = 36.0 / 737.28;
  // crest limit of the record in dB, 0 for none
  double papr = 0.0;
  // PA drive in place of the operating point's, 0 for none
  double drive = 0.0;
  // GAIN_REF over its latched value
  double gain_scale = 1.0;
  // record interpolated by the half-band of the path, with its images near half the rate
  bool halfband = false;
  // held delay and regularization towards the applied vector, off for the rows before the fixes
  bool hold = true;
  bool centre = true;
  HldEngBasis basis;
  uint32_t mu = 0x8000;
  uint32_t lambda = 2;
  int stage_fixed = kStageConvert;
  int captures = 8;
  // observed window: y(n) is the loop output of sample n - 4, so the lag is the loop delay plus 4
  int obs_advance = 4;
};

struct StudyResult {
  double aclr_before = 0.0;
  double aclr_after = 0.0;
  double nmse_before = 0.0;
  double nmse_after = 0.0;
  std::vector<double> loop_nmse;
  std::vector<double> delay;
  bool failed = false;
};

const int kStudyRecord = 1 << 15;
// hard operating point: crest limit of the record and GAIN_REF over its latched value (1 dB)
const double kStudyHardPapr = 5.0;
const double kStudyHardBackOff = 1.122;
bool g_study_verbose = false;
bool g_study_halfband = false;
double g_study_drive = 0.0;
double g_study_gain_scale = 1.0;
uint32_t g_study_mu = 0x8000;

// Output against the best 5-tap linear fit of the input, y behind u by lag
double study_output_nmse(const std::vector<HldCx>& u_in, const std::vector<HldCx>& y_in, int lag = 0) {
  const int taps = 5, half = 2;
  const int size = (int)std::min(u_in.size(), y_in.size() - lag);
  std::vector<HldCx> u(u_in.begin(), u_in.begin() + size), y(y_in.begin() + lag, y_in.begin() + lag + size);
  std::vector<HldDcx> a(taps * taps, 0.0), b(taps, 0.0);
  const int n0 = 64, n1 = (int)u.size() - 64;
  for (int n = n0; n < n1; n++)
    for (int i = 0; i < taps; i++) {
      HldDcx ui = u[n - i + half];
      for (int j = 0; j < taps; j++) a[i * taps + j] += std::conj(ui) * u[n - j + half];
      b[i] += std::conj(ui) * y[n];
    }
  bool ok = false;
  std::vector<HldDcx> h = HldEngineDouble::solve(a, b, taps, 0.0, &ok);
  if (!ok) return 0.0;
  double err = 0.0, sig = 0.0;
  for (int n = n0; n < n1; n++) {
    HldDcx fit = 0.0;
    for (int i = 0; i < taps; i++) fit += h[i] * u[n - i + half];
    err += std::norm(y[n] - fit);
    sig += std::norm(fit);
  }
  return 10.0 * std::log10(err / sig);
}

double study_aclr(const std::vector<HldCx>& x, double band) {
  return hld_aclr_db(x, band + 4.0 / 737.28, band + 4.0 / 737.28, 3.0 * (band + 4.0 / 737.28));
}

HldIq study_adc(const HldCx& v) {
  auto code = [](double x) { return (int32_t)std::max(-32768.0, std::min(32767.0, std::floor(x * 32768.0 + 0.5))); };
  return HldIq{code(v.real()), code(v.imag())};
}

// Section 4.4 actuator on a periodic record
std::vector<HldCx> study_actuate_fixed(const std::vector<HldIq>& u, const HldEngTables& tables) {
  const int size = (int)u.size();
  std::vector<HldCx> out(size);
  for (int n = 0; n < size; n++) {
    int64_t acc_i = 0, acc_q = 0;
    for (int t = 0; t < kHldDpdTerms; t++) {
      uint32_t cfg = tables.term_cfg[t];
      if (!(cfg & 1)) continue;
      const HldIq& s = u[(n - (int)((cfg >> 1) & 3) + size) % size];
      int idx = (int)hld_eng_index(u[(n - (int)((cfg >> 3) & 3) + size) % size]);
      int64_t cr = tables.lut_re[t][idx], ci = tables.lut_im[t][idx];
      acc_i += (int64_t)s.i * cr - (int64_t)s.q * ci;
      acc_q += (int64_t)s.i * ci + (int64_t)s.q * cr;
    }
    out[n] = HldCx(hld_sat16((acc_i + (1 << 15)) >> 16), hld_sat16((acc_q + (1 << 15)) >> 16)) / 32768.0;
  }
  return out;
}

std::vector<HldCx> study_actuate_double(const std::vector<HldIq>& u, const HldEngBasis& basis,
                                        const std::vector<HldDcx>& c, int highest_bin) {
  const int size = (int)u.size();
  std::vector<HldCx> out(size, 0.0);
  for (int n = 0; n < size; n++)
    for (int j = 0; j < basis.count; j++) {
      int t = basis.term[j];
      const HldIq& s = u[(n - basis.sig_delay[t] + size) % size];
      int bin = std::min((int)hld_eng_index(u[(n - basis.env_delay[t] + size) % size]), highest_bin);
      out[n] += c[j] * HldCx(s.i, s.q) / 32768.0 * std::pow((bin + 0.5) / 64.0, basis.power[j]);
    }
  return out;
}

// Exact delay by a golden-section search on the correlation around the whole-sample peak
double study_double_delay(const std::vector<HldDcx>& u, const std::vector<HldDcx>& y, int* lag) {
  auto correlation = [&](double delay) {
    std::vector<HldDcx> ys = HldEngineDouble::shift(y, delay, kHldEngCorrLen);
    HldDcx acc = 0.0;
    for (int n = 0; n < kHldEngCorrLen; n++) acc += u[n] * std::conj(ys[n]);
    return std::abs(acc);
  };
  int best = 0;
  double best_value = -1.0;
  for (int l = 0; l < kHldEngCorrLags; l++) {
    HldDcx acc = 0.0;
    for (int n = 0; n < kHldEngCorrLen; n++) acc += u[n] * std::conj(y[n + l]);
    if (std::abs(acc) > best_value) best_value = std::abs(acc), best = l;
  }
  *lag = best;
  double low = best - 1.0, high = best + 1.0;
  const double ratio = (std::sqrt(5.0) - 1.0) / 2.0;
  for (int k = 0; k < 40; k++) {
    double a = high - ratio * (high - low), b = low + ratio * (high - low);
    if (correlation(a) > correlation(b))
      high = b;
    else
      low = a;
  }
  return 0.5 * (low + high);
}

// Equilibrated system of section 6.5 in exact integers, then solved in long double
std::vector<HldDcx> study_solve_equilibrated(const HldEngNormal& normal, uint32_t lambda, const std::vector<HldDcx>& centre,
                                             bool* ok) {
  const int count = normal.count;
  auto exact = [](const HldEngEntry& e) { return HldDcx(std::ldexp((double)e.re, e.exp), std::ldexp((double)e.im, e.exp)); };
  std::vector<int> ei(count);
  for (int i = 0; i < count; i++) {
    const HldEngEntry& d = normal.at(i, i);
    __int128 v = (__int128)d.re << d.exp;
    int e = -40;
    auto shifted = [](__int128 x, int s) { return s >= 0 ? x >> s : x << -s; };
    while (shifted(v, 2 * e) >= ((__int128)1 << 30)) e++;
    ei[i] = e;
  }
  int eb = 0;
  for (;; eb++) {
    bool fits = true;
    for (int i = 0; i < count; i++) {
      HldDcx b = exact(normal.b[i]);
      double limit = std::ldexp(1.0, 30 + eb + ei[i]);
      fits = fits && std::fabs(b.real()) < limit && std::fabs(b.imag()) < limit;
    }
    if (fits) break;
  }
  // At and Bt rounded as the arithmetic shifts of the specification
  std::vector<HldDcx> at(count * count), bt(count);
  auto floor_shift = [](double v, int s) { return std::floor(std::ldexp(v, -s)); };
  for (int i = 0; i < count; i++) {
    for (int j = i; j < count; j++) {
      HldDcx v = exact(normal.at(i, j));
      HldDcx r(floor_shift(v.real(), ei[i] + ei[j]), floor_shift(v.imag(), ei[i] + ei[j]));
      at[i * count + j] = r;
      at[j * count + i] = std::conj(r);
    }
    at[i * count + i] += (double)lambda * 16384.0;
    HldDcx b = exact(normal.b[i]);
    bt[i] = HldDcx(floor_shift(floor_shift(b.real(), ei[i]), eb), floor_shift(floor_shift(b.imag(), ei[i]), eb));
    bt[i] += centre[i] * (double)lambda * 16384.0 * std::ldexp(1.0, ei[i] - eb);
  }
  std::vector<HldDcx> x = HldEngineDouble::solve(at, bt, count, 0.0, ok);
  if (!*ok) return x;
  // the equilibration of solve() is undone inside it, so x solves at x = bt
  for (int i = 0; i < count; i++) x[i] *= std::ldexp(1.0, 30 + eb - ei[i] - 30);
  return x;
}

StudyResult run_study(const StudyConfig& config) {
  StudyResult result;
  const HldEngBasis& basis = config.basis;
  const int count = basis.count;
  const int fixed = config.stage_fixed;
  HldPaParams params = hld_pa_params(config.path, config.point);
  if (config.drive > 0.0) params.drive = config.drive;
  HldPaPath pa(params);
  const HldCx rotate = std::polar(1.0, 0.2);

  std::vector<HldCx> noise = hld_band_noise(kStudyRecord, config.band, config.rms, 101 + 13 * config.path);
  if (config.papr > 0.0) hld_crest_limit(&noise, config.band, config.papr, 8);
  if (config.halfband) {
    // input-rate record interpolated by the half-band of the path, images included
    const double taps[6] = {82377, -24393, 11479, -5541, 2387, -773};
    std::vector<HldCx> in = hld_band_noise(kStudyRecord / 2, 2.0 * config.band, config.rms, 101 + 13 * config.path);
    if (config.papr > 0.0) hld_crest_limit(&in, 2.0 * config.band, config.papr, 8);
    const int half = kStudyRecord / 2;
    for (int k = 0; k < half; k++) {
      HldCx odd = 0.0;
      for (int j = 0; j < 6; j++) odd += taps[j] * (in[(k - j + half) % half] + in[(k + 1 + j) % half]);
      noise[2 * k] = in[k];
      noise[2 * k + 1] = odd / 131072.0;
    }
  }
  double peak = 0.0;
  for (const HldCx& v : noise) peak = std::max(peak, std::abs(v));
  if (g_study_verbose) std::printf("[papr %.2f dB] ", 20.0 * std::log10(peak / config.rms));
  std::vector<HldIq> u(kStudyRecord);
  for (int n = 0; n < kStudyRecord; n++)
    u[n] = HldIq{hld_sat16(std::lround(noise[n].real() * 32768.0)), hld_sat16(std::lround(noise[n].imag() * 32768.0))};
  std::vector<HldCx> u_cx(kStudyRecord);
  for (int n = 0; n < kStudyRecord; n++) u_cx[n] = HldCx(u[n].i, u[n].q) / 32768.0;

  // Periodic PA run: two periods, the second is kept
  auto pa_out = [&](const std::vector<HldCx>& x) {
    std::vector<HldCx> twice(x);
    twice.insert(twice.end(), x.begin(), x.end());
    std::vector<HldCx> y = pa.run(twice);
    return std::vector<HldCx>(y.begin() + kStudyRecord, y.end());
  };
  auto loop_out = [&](const std::vector<HldCx>& x) {
    std::vector<HldCx> twice(x);
    twice.insert(twice.end(), x.begin(), x.end());
    std::vector<HldCx> y = pa.delay_block(pa.run(twice));
    return std::vector<HldCx>(y.begin() + kStudyRecord, y.end());
  };

  std::vector<HldCx> before = pa_out(u_cx);
  result.aclr_before = study_aclr(before, config.band);
  result.nmse_before = study_output_nmse(u_cx, before);

  // Applied set: unit starting vector over all bins
  std::vector<HldDcx> c(count, 0.0);
  c[0] = 1.0;
  std::vector<HldEngCoef> cn(kHldEngMaxBasis);
  cn[0].re = 65536;
  int applied_bin = 63;
  uint32_t term_cfg[kHldDpdTerms];
  for (int t = 0; t < kHldDpdTerms; t++) term_cfg[t] = (uint32_t)(basis.sig_delay[t] << 1 | basis.env_delay[t] << 3);
  HldEngTables tables;
  hld_eng_convert(cn.data(), basis, term_cfg, applied_bin, &tables);

  HldEngHeldDelay held;
  bool double_held = false;
  double double_delay = 0.0;
  uint32_t gain_fixed = 0;
  double gain_double = 0.0;

  // GAIN_REF written before the first capture, as for a PA in compression
  if (config.gain_scale != 1.0) {
    HldCx cross = 0.0;
    double power = 0.0;
    const HldCx loop_gain = params.loop_gain;
    for (int n = 0; n < kStudyRecord; n++) {
      HldCx y = before[n] * loop_gain;
      cross += u_cx[n] * std::conj(y);
      power += std::norm(y);
    }
    gain_fixed = (uint32_t)std::lround(config.gain_scale * 32768.0 * std::abs(cross) / power);
    gain_double = gain_fixed / 32768.0;
  }

  auto actuate = [&]() {
    return fixed >= kStageConvert ? study_actuate_fixed(u, tables) : study_actuate_double(u, basis, c, applied_bin);
  };

  for (int k = 0; k < config.captures; k++) {
    // Capture k
    std::vector<HldCx> obs = loop_out(actuate());
    const int start = 4096 + 3001 * k % (kStudyRecord - 12288);
    std::vector<HldIq> uc(kHldEngSamples), yc(kHldEngSamples);
    std::vector<HldDcx> ud(kHldEngSamples), yd(kHldEngSamples);
    for (int n = 0; n < kHldEngSamples; n++) {
      uc[n] = u[start + n];
      yc[n] = study_adc(obs[start + n - config.obs_advance] * rotate);
      ud[n] = HldDcx(uc[n].i, uc[n].q) / 32768.0;
      yd[n] = HldDcx(yc[n].i, yc[n].q) / 32768.0;
    }

    // Delay
    HldEngAlign al;
    double delay = 0.0;
    if (fixed >= kStageDelay) {
      al = hld_eng_align(uc, yc, 0x4000, gain_fixed, true, config.hold ? &held : nullptr);
      if (al.outcome != kHldOutNone) {
        result.failed = true;
        break;
      }
      if (al.latched) gain_fixed = al.gain_ref;
      delay = al.delay / 32.0;
    } else {
      int lag = 0;
      double estimate = study_double_delay(ud, yd, &lag);
      if (!double_held || std::abs(lag - (int)std::floor(double_delay + 0.5)) > 1) {
        double_held = true;
        double_delay = estimate;
      }
      delay = double_delay;
    }
    result.delay.push_back(delay);

    // Filter
    std::vector<HldDcx> ya(kHldEngAlignLen);
    if (fixed >= kStageFilter) {
      for (int n = 0; n < kHldEngAlignLen; n++) ya[n] = HldDcx(al.ya[n].i, al.ya[n].q) / 32768.0;
    } else {
      ya = HldEngineDouble::shift(yd, delay, kHldEngAlignLen);
    }

    // Gain and error
    std::vector<HldDcx> e(kHldEngAlignLen);
    if (fixed >= kStageGain) {
      for (int n = 0; n < kHldEngAlignLen; n++) e[n] = HldDcx(al.error[n].i, al.error[n].q) / 32768.0;
      result.loop_nmse.push_back(al.nmse / 256.0);
    } else {
      HldDcx cg = 0.0;
      double eya = 0.0, ee = 0.0, eu = 0.0;
      for (int n = 0; n < kHldEngAlignLen; n++) cg += ud[n] * std::conj(ya[n]), eya += std::norm(ya[n]);
      if (gain_double == 0.0) gain_double = std::abs(cg) / eya;
      HldDcx g = std::polar(gain_double, std::arg(cg));
      for (int n = 0; n < kHldEngAlignLen; n++) {
        e[n] = g * ya[n] - ud[n];
        ee += std::norm(e[n]);
        eu += std::norm(ud[n]);
      }
      result.loop_nmse.push_back(10.0 * std::log10(ee / eu));
    }

    // Normal equations
    int highest = hld_eng_highest_bin(uc);
    std::vector<HldDcx> a(count * count, 0.0), b(count, 0.0);
    HldEngNormal normal;
    if (fixed >= kStageAccumulate) {
      std::vector<HldEngCoef> applied(kHldEngMaxBasis);
      for (int j = 0; j < count; j++)
        applied[j] = HldEngCoef{(int32_t)std::lround(c[j].real() * 65536.0), (int32_t)std::lround(c[j].imag() * 65536.0)};
      if (fixed >= kStageCholesky) applied = cn;
      std::vector<HldIq> ei(kHldEngAlignLen);
      for (int n = 0; n < kHldEngAlignLen; n++)
        ei[n] = fixed >= kStageGain ? al.error[n]
                                    : HldIq{(int32_t)std::lround(e[n].real() * 32768.0), (int32_t)std::lround(e[n].imag() * 32768.0)};
      normal = hld_eng_accumulate(uc, ei, basis, applied.data(), applied_bin, config.mu);
      auto exact = [](const HldEngEntry& v) { return HldDcx(std::ldexp((double)v.re, v.exp), std::ldexp((double)v.im, v.exp)); };
      for (int i = 0; i < count; i++) {
        for (int j = i; j < count; j++) {
          a[i * count + j] = exact(normal.at(i, j));
          a[j * count + i] = std::conj(a[i * count + j]);
        }
        b[i] = exact(normal.b[i]);
      }
    } else {
      std::vector<HldDcx> phi(count);
      for (int n = 3; n < kHldEngAlignLen; n++) {
        HldDcx xa = 0.0;
        for (int j = 0; j < count; j++) {
          int t = basis.term[j];
          int bin = (int)hld_eng_index(uc[n - basis.env_delay[t]]);
          phi[j] = ud[n - basis.sig_delay[t]] * std::pow((bin + 0.5) / 64.0, basis.power[j]);
          xa += c[j] * ud[n - basis.sig_delay[t]] * std::pow((std::min(bin, applied_bin) + 0.5) / 64.0, basis.power[j]);
        }
        HldDcx z = xa - (config.mu / 32768.0) * e[n];
        for (int i = 0; i < count; i++) {
          for (int j = 0; j < count; j++) a[i * count + j] += std::conj(phi[i]) * phi[j];
          b[i] += std::conj(phi[i]) * z;
        }
      }
    }

    // Solve
    bool ok = false;
    std::vector<HldDcx> next;
    if (fixed >= kStageCholesky) {
      HldEngSolve solve = hld_eng_solve(normal, config.lambda, config.centre ? cn.data() : nullptr);
      ok = !solve.fault;
      if (ok) {
        next.resize(count);
        for (int j = 0; j < count; j++) {
          cn[j] = solve.cn[j];
          next[j] = HldDcx(cn[j].re, cn[j].im) / 65536.0;
        }
      }
    } else if (fixed >= kStageEquilibrate) {
      next = study_solve_equilibrated(normal, config.lambda, c, &ok);
    } else {
      next = HldEngineDouble::solve(a, b, count, config.lambda / 65536.0, &ok, &c);
    }
    if (!ok) {
      if (g_study_verbose) std::printf("[solver fault at capture %d] ", k);
      result.failed = true;
      break;
    }
    c = next;
    applied_bin = hld_eng_fill_bin(highest);
    if (fixed >= kStageConvert && !hld_eng_convert(cn.data(), basis, term_cfg, applied_bin, &tables)) {
      if (g_study_verbose) std::printf("[conversion fault at capture %d] ", k);
      result.failed = true;
      break;
    }
  }

  std::vector<HldCx> after = pa_out(actuate());
  result.aclr_after = study_aclr(after, config.band);
  result.nmse_after = study_output_nmse(u_cx, after);
  return result;
}

// Basis from a text "m:l:p0-p1,m:l:p0-p1,...", one term per group
HldEngBasis parse_basis(const std::string& text) {
  HldEngBasis basis;
  int t = 0, j = 0;
  size_t pos = 0;
  while (pos < text.size() && t < kHldDpdTerms) {
    size_t end = text.find(',', pos);
    if (end == std::string::npos) end = text.size();
    int m = 0, l = 0, p0 = 0, p1 = 0;
    if (std::sscanf(text.substr(pos, end - pos).c_str(), "%d:%d:%d-%d", &m, &l, &p0, &p1) == 4) {
      basis.sig_delay[t] = m;
      basis.env_delay[t] = l;
      for (int p = p0; p <= p1 && j < kHldEngMaxBasis; p++) {
        basis.term[j] = t;
        basis.power[j] = p;
        j++;
      }
      t++;
    }
    pos = end + 1;
  }
  basis.count = j;
  return basis;
}

// Output NMSE of every path after the given captures, stage by stage, and the two rules before their fixes
void study_table(const std::string& basis_text, int captures, uint32_t lambda) {
  HldEngBasis basis = parse_basis(basis_text);
  std::printf("study table: basis %s (%d entries), %d captures, lambda %u%s\n", basis_text.c_str(), basis.count,
              captures, lambda, g_study_halfband ? ", half-band record" : "");
  struct Row {
    const char* name;
    int stage;
    bool hold;
    bool centre;
  };
  const Row rows[] = {
      {kStageNames[0], 0, true, true},           {kStageNames[1], 1, true, true},
      {kStageNames[2], 2, true, true},           {kStageNames[3], 3, true, true},
      {kStageNames[4], 4, true, true},           {kStageNames[5], 5, true, true},
      {kStageNames[6], 6, true, true},           {kStageNames[7], 7, true, true},
      {"all fixed, delay estimated afresh", 7, false, true},
      {"all fixed, regularization towards zero", 7, true, false},
  };
  for (const Row& row : rows) {
    std::printf("%-40s", row.name);
    for (int point = 0; point < 2; point++)
      for (int p = 0; p < 4; p++) {
        StudyConfig config;
        config.path = p;
        config.point = point;
        config.basis = basis;
        config.captures = captures;
        config.lambda = lambda;
        config.stage_fixed = row.stage;
        config.hold = row.hold;
        config.centre = row.centre;
        config.halfband = g_study_halfband;
        if (point == kHldPaHard) {
          config.papr = kStudyHardPapr;
          config.gain_scale = kStudyHardBackOff;
        }
        StudyResult r = run_study(config);
        std::printf(" %6.1f%s", r.nmse_after, r.failed ? "!" : "");
        std::fflush(stdout);
      }
    std::printf("\n");
  }
}

void study_main(const std::string& basis_text, int point, int captures, uint32_t lambda, int stage_low, int stage_high,
                double rms, double papr) {
  HldEngBasis basis = parse_basis(basis_text);
  std::printf("study: basis %s (%d entries), point %d, %d captures, lambda %u, rms %.3f\n", basis_text.c_str(),
              basis.count, point, captures, lambda, rms);
  for (int stage = stage_low; stage <= stage_high; stage++) {
    std::printf("%-40s", kStageNames[stage]);
    for (int p = 0; p < 4; p++) {
      StudyConfig config;
      config.path = p;
      config.point = point;
      config.basis = basis;
      config.captures = captures;
      config.lambda = lambda;
      config.stage_fixed = stage;
      config.rms = rms;
      config.papr = papr;
      config.drive = g_study_drive;
      config.mu = g_study_mu;
      config.gain_scale = g_study_gain_scale;
      config.halfband = g_study_halfband;
      StudyResult r = run_study(config);
      double tail = 0.0;
      for (size_t k = r.loop_nmse.size() / 2; k < r.loop_nmse.size(); k++) tail += std::pow(10.0, r.loop_nmse[k] / 10.0);
      tail = 10.0 * std::log10(tail / std::max<size_t>(1, r.loop_nmse.size() - r.loop_nmse.size() / 2));
      if (g_study_verbose) {
        std::printf(" [");
        for (double v : r.loop_nmse) std::printf(" %.1f", v);
        std::printf(" ]");
      }
      std::printf(" | %5.1f %5.1f %6.1f %6.1f %6.1f%s", r.aclr_before, r.aclr_before - r.aclr_after, r.nmse_before,
                  r.nmse_after, tail, r.failed ? "!" : "");
      std::fflush(stdout);
    }
    std::printf("\n");
  }
}


// ============================================================================
// Recommended configuration, closed loop on every path
// ============================================================================
// Whole-sample lag of y behind u from the cross-correlation
int best_lag(const std::vector<HldCx>& u, const std::vector<HldCx>& y, int max_lag) {
  int best = 0;
  double best_value = -1.0;
  for (int lag = 0; lag <= max_lag; lag++) {
    HldCx acc = 0.0;
    for (size_t n = 0; n + lag < y.size() && n < u.size(); n++) acc += y[n + lag] * std::conj(u[n]);
    if (std::abs(acc) > best_value) best_value = std::abs(acc), best = lag;
  }
  return best;
}

int g_rec_refreshes = 6;
uint32_t g_rec_lambda = 64;

void test_recommended(int point, const char* name) {
  const uint32_t lambda = g_rec_lambda;
  const int refreshes = g_rec_refreshes;
  HldEngBasis basis = parse_basis("0:0:0-6,1:1:0-4,2:2:0-4,0:1:1-4,3:3:0-2");
  const uint32_t slot_len = work_slot(basis.count);
  const bool hard = point == kHldPaHard;
  Bench bench(0.244, 36.0 / 368.64, hard ? kStudyHardPapr : 0.0, point);

  bench.write(kSlotLen, slot_len);
  bench.write(kObsOffset, 16);
  bench.write(kNumBasis, basis.count);
  bench.write(kLambda, lambda);
  for (int t = 0; t < kHldDpdTerms; t++) bench.write(kTermCfg + 4 * t, (basis.sig_delay[t] << 1) | (basis.env_delay[t] << 3));
  for (int j = 0; j < basis.count; j++) bench.write(kBasis + 4 * j, basis.term[j] | (basis.power[j] << 3));
  for (int p = 0; p < 4; p++) {
    bench.write(kCoefStore + 0x100 * p, 65536);
    bench.write(path_reg(p, kGainRef), 0);
  }

  // Without predistortion, one period of the stimulus
  const int period = (int)bench.stimulus[0].size();
  bench.run(2000);
  bench.record_all = true;
  bench.run(period);
  bench.record_all = false;
  double aclr_before[4];
  uint32_t gain_ref[4] = {0, 0, 0, 0};
  std::vector<HldCx> u_period[4];
  std::vector<uint32_t> index_period[4];
  for (int p = 0; p < 4; p++) {
    u_period[p] = bench.taps_all[p];
    index_period[p] = bench.index_all[p];
    std::vector<HldCx> out = bench.pa[p]->run(bench.dac_all[p]);
    aclr_before[p] = hld_aclr_db(out, 40.0 / 737.28, 40.0 / 737.28, 120.0 / 737.28);
    if (hard) {
      HldCx loop_gain = bench.pa[p]->params().loop_gain, cross = 0.0;
      double power = 0.0;
      for (size_t n = 0; n < out.size(); n++) {
        cross += bench.dac_all[p][n] * std::conj(out[n] * loop_gain);
        power += std::norm(out[n] * loop_gain);
      }
      gain_ref[p] = (uint32_t)std::lround(kStudyHardBackOff * 32768.0 * std::abs(cross) / power);
      bench.write(path_reg(p, kGainRef), gain_ref[p]);
    }
    bench.dac_all[p].clear();
    bench.taps_all[p].clear();
    bench.index_all[p].clear();
  }

  // Path p captures refresh k in slot p + 4k, the set of the sixth is applied through slot p + 29
  for (int p = 0; p < 4; p++) bench.write(path_reg(p, kMode), 2);
  const uint32_t measure = 3 + 4 * refreshes + 2;
  bench.run_to_slot(measure);
  bench.run(1000);
  bench.record_all = true;
  bench.run(32768);
  bench.record_all = false;

  for (int p = 0; p < 4; p++) {
    const std::vector<HldCx>& u = bench.taps_all[p];
    std::vector<HldCx> out = bench.pa[p]->run(bench.dac_all[p]);
    double aclr_after = hld_aclr_db(out, 40.0 / 737.28, 40.0 / 737.28, 120.0 / 737.28);
    int lag = best_lag(u, out, 64);
    double nmse_fixed = study_output_nmse(u, out, lag);

    // Double precision on the same captures
    HldEngineDoubleConfig config;
    config.basis = basis;
    config.mu = 1.0;
    config.lambda = lambda / 65536.0;
    config.gain_ref = gain_ref[p] / 32768.0;
    HldEngineDouble reference(config);
    std::vector<HldCx> start_vector(basis.count, 0.0);
    start_vector[0] = 1.0;
    reference.set_applied(start_vector, 63);
    HldPaPath pa(hld_pa_params(p, point));

    // Captures of the engine, cut from the periodic record with their history
    std::vector<uint32_t> starts;
    for (const auto& job : bench.engine->jobs())
      if (job.path == p && job.captured && job.kind == HldEngineModel::kAdapt) starts.push_back(job.capture_index);
    const std::vector<HldCx>& up = u_period[p];
    const int length = (int)up.size();
    bool double_ok = (int)starts.size() >= refreshes && length == 2 * period;
    for (int b = 1; b < period && double_ok; b++) double_ok = index_period[p][b] == index_period[p][0] + (uint32_t)b;
    std::vector<HldCx> twice(up);
    twice.insert(twice.end(), up.begin(), up.end());
    for (int k = 0; k < refreshes && double_ok; k++) {
      std::vector<HldCx> full = pa.delay_block(pa.run(reference.actuate(twice, reference.applied(), reference.applied_bin())));
      int begin = 2 * (int)((starts[k] - index_period[p][0]) % (uint32_t)period);
      std::vector<HldCx> uc(kHldEngSamples), yc(kHldEngSamples);
      for (int n = 0; n < kHldEngSamples; n++) {
        uc[n] = up[(begin + n) % length];
        yc[n] = full[length + (begin + n - 4 + length) % length];
      }
      HldEngineDoubleStep step = reference.step(uc, yc);
      double_ok = step.aligned && step.solved;
      if (getenv("HLD_ENGINE_TRACE")) std::printf("double path %d step %d nmse %.2f delay %.3f bin %d\n", p, k, step.nmse_db, step.delay, step.highest_bin);
    }
    if (getenv("HLD_ENGINE_TRACE"))
      for (const auto& job : bench.engine->jobs())
        if (job.path == p && job.captured)
          std::printf("fixed path %d slot %d outcome %d nmse %.2f delay %.3f bin %d\n", p, job.slot, job.outcome, job.nmse / 256.0, job.delay / 32.0, job.highest_bin);
    std::string label = std::string(name) + fmt(": path %.0f", p);
    check(double_ok, label + fmt(" double loop on %.0f captures", (double)starts.size()));
    std::vector<HldCx> x = reference.actuate(u, reference.applied(), reference.applied_bin());
    std::vector<HldCx> out_double = pa.run(x);
    double nmse_double = study_output_nmse(u, out_double, 0);
    double aclr_double = hld_aclr_db(out_double, 40.0 / 737.28, 40.0 / 737.28, 120.0 / 737.28);

    uint32_t faults = bench.read(path_reg(p, kFaultCount)), misses = bench.read(path_reg(p, kMissCount));
    std::printf("%s: path %d ACLR %.1f -> %.1f dB (%.1f dB), NMSE fixed %.2f dB, double %.2f dB (ACLR %.1f dB), "
                "faults %u, misses %u, ENG_DELAY 0x%05X, GAIN_REF 0x%04X\n",
                name, p, aclr_before[p], aclr_after, aclr_before[p] - aclr_after, nmse_fixed, nmse_double, aclr_double,
                faults, misses, bench.read(path_reg(p, 0x34)), bench.read(path_reg(p, kGainRef)));
    check(aclr_before[p] - aclr_after >= 15.0, label + fmt(" ACLR improvement %.1f dB, at least 15", aclr_before[p] - aclr_after));
    check(nmse_fixed - nmse_double <= 1.0, label + fmt(" fixed NMSE %.2f dB within 1 dB of double %.2f dB", nmse_fixed, nmse_double));
    check(misses == 0, label + " no misses");
  }
}

}  // namespace

int main(int argc, char** argv) {
  int iterations = 12;
  std::string study, table;
  bool recommended = false;
  int point = kHldPaMild, captures = 8, stage_low = 0, stage_high = kStageConvert;
  uint32_t lambda = 2;
  double rms = 0.244, papr = 0.0;
  for (int k = 1; k < argc; k++)
    if (!std::strcmp(argv[k], "--iterations") && k + 1 < argc)
      iterations = std::atoi(argv[++k]);
    else if (!std::strcmp(argv[k], "--dump") && k + 1 < argc)
      g_dump = argv[++k];
    else if (!std::strcmp(argv[k], "--recommended"))
      recommended = true;
    else if (!std::strcmp(argv[k], "--rec-lambda") && k + 1 < argc)
      g_rec_lambda = (uint32_t)std::strtoul(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--refreshes") && k + 1 < argc)
      g_rec_refreshes = std::atoi(argv[++k]);
    else if (!std::strcmp(argv[k], "--table") && k + 1 < argc)
      table = argv[++k];
    else if (!std::strcmp(argv[k], "--study") && k + 1 < argc)
      study = argv[++k];
    else if (!std::strcmp(argv[k], "--point") && k + 1 < argc)
      point = std::atoi(argv[++k]);
    else if (!std::strcmp(argv[k], "--captures") && k + 1 < argc)
      captures = std::atoi(argv[++k]);
    else if (!std::strcmp(argv[k], "--lambda") && k + 1 < argc)
      lambda = (uint32_t)std::atoi(argv[++k]);
    else if (!std::strcmp(argv[k], "--stages") && k + 2 < argc)
      stage_low = std::atoi(argv[++k]), stage_high = std::atoi(argv[++k]);
    else if (!std::strcmp(argv[k], "--rms") && k + 1 < argc)
      rms = std::atof(argv[++k]);
    else if (!std::strcmp(argv[k], "--papr") && k + 1 < argc)
      papr = std::atof(argv[++k]);
    else if (!std::strcmp(argv[k], "--drive") && k + 1 < argc)
      g_study_drive = std::atof(argv[++k]);
    else if (!std::strcmp(argv[k], "--mu") && k + 1 < argc)
      g_study_mu = (uint32_t)std::strtoul(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--gain-scale") && k + 1 < argc)
      g_study_gain_scale = std::atof(argv[++k]);
    else if (!std::strcmp(argv[k], "--halfband"))
      g_study_halfband = true;
    else if (!std::strcmp(argv[k], "--verbose"))
      g_study_verbose = true;

  // Linearization study only
  if (recommended) {
    test_recommended(kHldPaMild, "recommended_mild");
    test_recommended(kHldPaHard, "recommended_hard");
    std::printf("engine_selftest: %d passed, %d failed\n", g_passed, g_failed);
    return g_failed == 0 ? 0 : 1;
  }
  if (!table.empty()) {
    study_table(table, captures, lambda);
    return 0;
  }
  if (!study.empty()) {
    study_main(study, point, captures, lambda, stage_low, stage_high, rms, papr);
    return 0;
  }

  test_tables();
  test_alignment();
  test_solver();
  test_conversion();
  test_accumulation_clocks();
  test_register_map();
  test_default_schedule();
  test_edf();
  test_period_zero();
  test_capture_start();
  test_starting_vector_select();
  test_engine_reset_schedule();
  test_swap_hold();
  test_same_clock_rank();
  test_mode_change();
  test_closed_loop(iterations);
  test_recommended(kHldPaMild, "recommended_mild");
  test_recommended(kHldPaHard, "recommended_hard");

  std::printf("engine_selftest: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
