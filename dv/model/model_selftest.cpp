// ============================================================================
// model_selftest.cpp : path model checks against the specification
// ============================================================================

#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "hld_case.h"
#include "hld_double_model.h"
#include "hld_tx_model.h"

namespace {

int g_passed = 0;
int g_failed = 0;

void check(bool condition, const std::string& what) {
  if (condition) {
    g_passed++;
  } else {
    g_failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::string fmt(const char* format, long a = 0, long b = 0, long c = 0) {
  char text[256];
  std::snprintf(text, sizeof(text), format, a, b, c);
  return text;
}

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------
const uint32_t kPathCtrl   = 0x000;
const uint32_t kStatus     = 0x004;
const uint32_t kSwapReq    = 0x008;
const uint32_t kPeriod     = 0x00C;
const uint32_t kOffset     = 0x010;
const uint32_t kIndex      = 0x014;
const uint32_t kSwapIndex  = 0x018;
const uint32_t kSwitch     = 0x01C;
const uint32_t kUnderflow  = 0x020;
const uint32_t kPulse1     = 0x024;
const uint32_t kClip1      = 0x028;
const uint32_t kPulse2     = 0x02C;
const uint32_t kThresh1    = 0x040;
const uint32_t kThresh2    = 0x044;
const uint32_t kCommit     = 0x048;
const uint32_t kTermCfg    = 0x200;
const uint32_t kLutStage   = 0x240;
const uint32_t kLut        = 0x800;

uint32_t car_ctrl(int c) { return 0x050 + 16 * c; }
uint32_t car_freq(int c) { return 0x054 + 16 * c; }
uint32_t car_weight(int c) { return 0x058 + 16 * c; }
uint32_t car_proto(int c, int k) { return 0x100 + 128 * c + 4 * k; }

// ----------------------------------------------------------------------------
// Bench around one model
// ----------------------------------------------------------------------------
struct Output {
  uint64_t clock;
  HldIq dac0;
  HldIq dac1;
};

struct Bench {
  HldTxPathModel model;
  std::vector<uint64_t> accept_clock;
  std::vector<HldIq> accepted;
  std::vector<Output> output;

  uint32_t read(uint32_t offset) {
    uint32_t data = 0xDEADBEEF;
    if (!model.reg_read(offset, &data)) return 0xDEADBEEF;
    return data;
  }

  bool write(uint32_t offset, uint32_t data) {
    bool ok = model.reg_write(offset, data);
    step(false, {0, 0}, true);
    return ok;
  }

  HldPathPortsOut step(bool valid, HldIq data, bool ready) {
    HldPathPortsOut out = model.outputs();
    if (valid && out.tx_tready) {
      accept_clock.push_back(model.clock_count());
      accepted.push_back(data);
    }
    if (out.dac_tvalid && ready) output.push_back({model.clock_count(), out.dac0, out.dac1});
    model.clock({valid, data, ready});
    return out;
  }

  void idle(int clocks) {
    for (int k = 0; k < clocks; k++) step(false, {0, 0}, true);
  }

  void path_reset() {
    write(kPathCtrl, 1);
    write(kPathCtrl, 0);
    accept_clock.clear();
    accepted.clear();
    output.clear();
  }
};

// Single carrier shadow with a short low-pass prototype
void program_carrier(Bench& bench, int freq, uint32_t thresh1, uint32_t thresh2) {
  bench.write(kThresh1, thresh1);
  bench.write(kThresh2, thresh2);
  bench.write(car_ctrl(0), 1);
  bench.write(car_freq(0), (uint32_t)freq & 0xFFFF);
  bench.write(car_weight(0), 3500);
  for (int k = 0; k < 25; k++) {
    double tap = 8000.0 * (k == 0 ? 1.0 : std::sin(0.3 * k) / (0.3 * k)) * (0.54 + 0.46 * std::cos(M_PI * k / 25));
    bench.write(car_proto(0, k), (uint32_t)(int)std::lround(tap) & 0xFFFF);
  }
}

void commit_and_wait(Bench& bench) {
  bench.write(kCommit, 1);
  for (int k = 0; k < 2000 && (bench.read(kStatus) & 0x80); k++) bench.idle(1);
}

double magnitude(const HldIq& x) { return std::hypot((double)x.i, (double)x.q); }

// Independent lane 1 from the half-band formula
HldIq halfband_lane1(const std::vector<HldIq>& x, long s) {
  static const long c[6] = {82377, -24393, 11479, -5541, 2387, -773};
  auto at = [&](long n) { return (n < 0 || n >= (long)x.size()) ? HldIq{0, 0} : x[n]; };
  long long si = 0, sq = 0;
  for (int j = 0; j < 6; j++) {
    si += c[j] * (long long)(at(s - j).i + at(s + 1 + j).i);
    sq += c[j] * (long long)(at(s - j).q + at(s + 1 + j).q);
  }
  auto shift = [](long long v) {
    long long r = (v + 65536) >= 0 ? (v + 65536) / 131072 : -((-(v + 65536) + 131071) / 131072);
    return (int32_t)std::max(-32768LL, std::min(32767LL, r));
  };
  return {shift(si), shift(sq)};
}

// ============================================================================
// Latency and identity
// ============================================================================
void test_latency_identity() {
  Bench bench;
  std::mt19937 rng(1);
  std::uniform_int_distribution<int> value(-12000, 12000);
  std::bernoulli_distribution gap(0.3);

  // Taken sequence by clock, zeros where the path inserts an empty sample
  std::vector<HldIq> taken;
  std::vector<bool> real;
  taken.push_back({0, 0});
  real.push_back(false);
  for (int t = 0; t < 3000; t++) {
    bool valid = t < 2800 && !gap(rng);
    HldIq data = {value(rng), value(rng)};
    size_t before = bench.accepted.size();
    bench.step(valid, data, true);
    bool took = bench.accepted.size() != before;
    taken.push_back(took ? data : HldIq{0, 0});
    real.push_back(took);
  }

  check(bench.output.size() == bench.accepted.size(), "latency: every accepted sample leaves");
  bool latency_ok = true, lane0_ok = true, lane1_ok = true;
  for (size_t k = 0; k < bench.output.size() && k < bench.accepted.size(); k++) {
    if (bench.output[k].clock != bench.accept_clock[k] + 122) latency_ok = false;
    const HldIq& in = bench.accepted[k];
    if (bench.output[k].dac0.i != in.i || bench.output[k].dac0.q != in.q) lane0_ok = false;
    long s = (long)bench.accept_clock[k] + 1;
    HldIq lane1 = halfband_lane1(taken, s);
    if (bench.output[k].dac1.i != lane1.i || bench.output[k].dac1.q != lane1.q) lane1_ok = false;
  }
  check(latency_ok, "latency: 122 clocks from input to DAC with input gaps");
  check(lane0_ok, "identity: lane 0 equals the input with unconfigured banks");
  check(lane1_ok, "identity: lane 1 matches the half-band formula with empty samples as zeros");

  check(bench.read(kUnderflow) == (uint32_t)(3000 - bench.accepted.size()),
        fmt("underflow count %ld equals the empty advances %ld", bench.read(kUnderflow), 3000 - bench.accepted.size()));
  check(bench.read(kIndex) == 3000u, "sample index counts every advance");
}

// ============================================================================
// Flow control
// ============================================================================
void test_backpressure() {
  std::mt19937 rng(2);
  std::uniform_int_distribution<int> value(-12000, 12000);
  std::vector<HldIq> stream;
  for (int k = 0; k < 4000; k++) stream.push_back({value(rng), value(rng)});

  // Reference run without backpressure
  Bench free_run;
  for (size_t k = 0; free_run.output.size() < 3000;) {
    size_t before = free_run.accepted.size();
    free_run.step(true, stream[k], true);
    if (free_run.accepted.size() != before) k++;
  }

  // Random DAC backpressure
  Bench bench;
  std::bernoulli_distribution ready(0.4);
  bool stable = true, tready_rule = true, out_bounded = true;
  bool prev_valid = false, prev_ready = true;
  HldIq prev0 = {0, 0}, prev1 = {0, 0};
  for (size_t k = 0; bench.output.size() < 3000 && bench.model.clock_count() < 20000;) {
    bool r = ready(rng);
    // Input slice occupancy from accepted count less the real samples taken
    uint32_t taken = bench.read(kIndex) - bench.read(kUnderflow);
    size_t in_count = bench.accepted.size() - taken;
    size_t before = bench.accepted.size();
    HldPathPortsOut out = bench.step(true, stream[k], r);
    if (bench.accepted.size() != before) k++;
    if (out.tx_tready != (in_count < 2)) tready_rule = false;
    if (in_count > 2) out_bounded = false;
    if (prev_valid && !prev_ready) {
      if (!out.dac_tvalid || out.dac0.i != prev0.i || out.dac0.q != prev0.q || out.dac1.i != prev1.i ||
          out.dac1.q != prev1.q)
        stable = false;
    }
    prev_valid = out.dac_tvalid;
    prev_ready = r;
    prev0 = out.dac0;
    prev1 = out.dac1;
  }
  check(tready_rule, "flow: s_axis_tx_tready = (in_count < 2)");
  check(out_bounded, "flow: input slice never above two entries");
  check(stable, "flow: DAC beat held stable until accepted");

  bool same = bench.output.size() >= 3000;
  for (size_t k = 0; same && k < 3000; k++) {
    const Output& a = bench.output[k];
    const Output& b = free_run.output[k];
    if (a.dac0.i != b.dac0.i || a.dac0.q != b.dac0.q || a.dac1.i != b.dac1.i || a.dac1.q != b.dac1.q) same = false;
  }
  check(same, "flow: backpressure changes no output value, order or count");

  // DAC never ready: two beats in the output slice, 120 in flight, two in the input slice
  Bench stalled;
  for (int t = 0; t < 400; t++) stalled.step(true, stream[stalled.accepted.size()], false);
  check(stalled.accepted.size() == 124, fmt("flow: stalled path holds 124 samples (got %ld)", stalled.accepted.size()));
  check(stalled.read(kIndex) == 123, fmt("flow: stalled path stops after 123 advances (got %ld)", stalled.read(kIndex)));
  HldPathPortsOut out = stalled.model.outputs();
  check(out.dac_tvalid && !out.tx_tready, "flow: stalled path shows valid DAC and no input ready");
  check(out.dac0.i == stream[0].i && out.dac0.q == stream[0].q, "flow: oldest beat presented first");
}

// ============================================================================
// Pulse bank
// ============================================================================
void test_pulse_bank() {
  Bench bench;
  program_carrier(bench, 0, 10000, 12000);
  uint32_t index = bench.read(kIndex);
  bench.write(kCommit, 1);
  check(bench.read(kSwitch) == index + 512, "commit: SWITCH_INDEX is SAMPLE_INDEX of the write plus 512");
  check(bench.read(kStatus) & 0x80, "commit: pending after the write");

  const HldPulseBank& bank = bench.model.pulse_bank(1);
  check(!bank.null, "bank: one enabled carrier with positive D is not null");
  check(bank.re[24] == 65536 && bank.im[24] == 0, "bank: P[24] = (65536, 0)");

  // Single carrier at F = 0: real, symmetric and scaled by 65534 hp[|d|] / hp[0]
  bool symmetric = true, scaled = true, real = true;
  int32_t proto0 = (int32_t)bench.read(car_proto(0, 0));
  for (int d = 1; d <= 23; d++) {
    if (bank.re[24 + d] != bank.re[24 - d]) symmetric = false;
    if (bank.im[24 + d] != 0 || bank.im[24 - d] != 0) real = false;
    double expect = 65534.0 * (int32_t)bench.read(car_proto(0, d)) / proto0;
    if (std::fabs(bank.re[24 + d] - expect) > 1.0) scaled = false;
  }
  check(symmetric && real, "bank: F = 0 pulse is real and symmetric");
  check(scaled, "bank: taps within 1 LSB of 65534 hp[|d|] / hp[0]");

  // Refusals while pending
  check(!bench.model.reg_write(kCommit, 1), "commit: second commit while pending is refused");
  check(!bench.model.reg_write(kThresh1, 5), "commit: threshold write while pending is refused");
  check(!bench.model.reg_write(car_proto(1, 3), 5), "commit: prototype write while pending is refused");
  check(bench.read(kThresh1) == 10000, "commit: refused write changes nothing");
  for (int k = 0; k < 600 && (bench.read(kStatus) & 0x80); k++) bench.idle(1);
  check(bench.read(kIndex) == index + 512, "commit: pending ends when SAMPLE_INDEX reaches s_sw");
  uint32_t status = bench.read(kStatus);
  check((status & 0x20) && (status & 0x40), "commit: CFR_BANK 1 and CFR_ACTIVE after the switch");
  check(bench.write(kThresh1, 5), "commit: shadow write accepted after the switch");

  // Two carriers, one disabled, and null cases
  HldCfrShadow shadow;
  shadow.carrier[0].enable = true;
  shadow.carrier[0].weight = 100;
  shadow.carrier[0].proto[0] = -5;
  check(hld_build_pulse_bank(shadow).null, "bank: D <= 0 gives a null bank");
  shadow.carrier[0].enable = false;
  check(hld_build_pulse_bank(shadow).null, "bank: no enabled carrier gives a null bank");
}

// ============================================================================
// Excess and crest reduction
// ============================================================================
void test_cordic() {
  std::mt19937 rng(3);
  std::uniform_int_distribution<int> value(-32768, 32767);
  std::uniform_int_distribution<int> thresh(1000, 32767);
  double worst = 0.0;
  for (int k = 0; k < 200000; k++) {
    int32_t i = value(rng), q = value(rng);
    uint32_t a = (uint32_t)thresh(rng);
    // The excess is only formed for peaks, which lie outside the threshold circle
    if (std::hypot((double)i, (double)q) <= a) continue;
    int64_t e_re, e_im;
    hld_cordic_excess(i, q, a, &e_re, &e_im);
    double mag = std::hypot((double)i, (double)q);
    double ur = 4.0 * i - e_re, ui = 4.0 * q - e_im;
    double err = std::hypot(ur - 4.0 * a * i / mag, ui - 4.0 * a * q / mag);
    worst = std::max(worst, err);
  }
  // Bound of 5 LSB: sixteen truncating iterations add under one unit each at scale 4, the residual angle
  // atan(2^-15) adds one LSB at full scale and the rounded 39797 well under one
  check(worst <= 20.0, fmt("cordic: (U, V) within 5 LSB of 4 A x / |x| (worst %ld / 4 LSB)", (long)std::ceil(worst)));
}

// Known answers from a separate evaluation of the section 4.1 and 4.2 steps in exact integer arithmetic
const int32_t kCordicKnown[][5] = {
    {20000, -9000, 12000, 36232, -16304},
    {-32768, 0, 16000, -67071, 1},
    {0, 32767, 20000, 1, 51066},
    {-25000, -20000, 1, -99997, -79999},
    {30000, 30000, 32767, 27323, 27319},
    {12345, -1, 12000, 1376, -1},
    {-1, -23456, 9999, -3, -53825},
    {18000, 17999, 21000, 12603, 12599},
};

const int32_t kPulseKnown[48][2] = {
    {-46, 43},      {-144, -13},    {-160, -111},   {-15, -135},    {140, -46},     {-48, 45},
    {-615, -113},   {-854, -707},   {84, -1555},    {1846, -1942},  {3041, -811},   {2422, 1731},
    {535, 3591},    {-722, 2458},   {-228, -839},   {1863, -1562},  {3636, 3832},   {1667, 11922},
    {-6426, 13886}, {-19313, 4015}, {-26564, -13168}, {-15566, -26419}, {14380, -27609}, {49812, -17133},
    {65536, 0},     {49812, 17133}, {14380, 27609}, {-15566, 26419}, {-26564, 13168}, {-19313, -4015},
    {-6426, -13886}, {1667, -11922}, {3636, -3832},  {1863, 1562},   {-228, 839},    {-722, -2458},
    {535, -3591},   {2422, -1731},  {3041, 811},    {1846, 1942},   {84, 1555},     {-854, 707},
    {-615, 113},    {-48, -45},     {140, 46},      {-15, 135},     {-160, 111},    {-144, 13},
};

void test_known_answers() {
  bool cordic_ok = true;
  for (const auto& v : kCordicKnown) {
    int64_t e_re, e_im;
    hld_cordic_excess(v[0], v[1], (uint32_t)v[2], &e_re, &e_im);
    if (e_re != v[3] || e_im != v[4]) cordic_ok = false;
  }
  check(cordic_ok, "cordic: excess matches the known answers bit for bit");

  const int32_t proto[2][25] = {
      {8738, 7715, 5090, 1960, -500, -1602, -1391, -480, 387, 740, 551, 109, -246,
       -336, -201, -1, 123, 126, 56, -14, -42, -32, -9, 5, 6},
      {3392, 3317, 3098, 2758, 2328, 1848, 1357, 895, 491, 166, -70, -219, -289,
       -299, -266, -210, -146, -87, -39, -7, 11, 17, 16, 12, 6},
  };
  HldCfrShadow shadow;
  shadow.carrier[0].enable = true;
  shadow.carrier[0].freq = -5333;
  shadow.carrier[0].weight = 3500;
  shadow.carrier[1].enable = true;
  shadow.carrier[1].freq = 7111;
  shadow.carrier[1].weight = 17500;
  for (int k = 0; k < 25; k++) {
    shadow.carrier[0].proto[k] = proto[0][k];
    shadow.carrier[1].proto[k] = proto[1][k];
  }
  HldPulseBank bank = hld_build_pulse_bank(shadow);
  bool pulse_ok = !bank.null;
  for (int k = 0; k < 48; k++)
    if (bank.re[k] != kPulseKnown[k][0] || bank.im[k] != kPulseKnown[k][1]) pulse_ok = false;
  check(pulse_ok, "bank: two-carrier pulse matches the known answers bit for bit");
}

// Stream a list of samples into a freshly reset path and return lane 0 by sample index
std::vector<HldIq> run_sequence(Bench& bench, const std::vector<HldIq>& x) {
  bench.path_reset();
  size_t k = 0;
  while (bench.output.size() < x.size() && bench.model.clock_count() < 100000) {
    size_t before = bench.accepted.size();
    bench.step(k < x.size(), k < x.size() ? x[k] : HldIq{0, 0}, true);
    if (bench.accepted.size() != before) k++;
  }
  std::vector<HldIq> lane0;
  for (const Output& o : bench.output) lane0.push_back(o.dac0);
  return lane0;
}

void test_lone_peak() {
  Bench bench;
  const uint32_t a1 = 12000, a2 = 14000;
  program_carrier(bench, 1500, a1, a2);
  commit_and_wait(bench);

  std::vector<HldIq> x(400, HldIq{0, 0});
  x[100] = {20000, -9000};
  std::vector<HldIq> y = run_sequence(bench, x);
  check(y.size() == x.size(), "lone peak: all samples out");
  if (y.size() != x.size()) return;
  check(std::fabs(magnitude(y[100]) - a1) <= 2.0,
        fmt("lone peak: pulled to the threshold within 2 LSB (|y| %ld, A %ld)", std::lround(magnitude(y[100])), a1));
  check(bench.read(kPulse1) == 1 && bench.read(kClip1) == 0 && bench.read(kPulse2) == 0,
        "lone peak: one stage 1 pulse, no clip, no stage 2 pulse");

  // Neighbours carry the pulse of the bank formula, evaluated here in double precision
  std::complex<double> xin(x[100].i, x[100].q);
  std::complex<double> e = xin * (1.0 - a1 / std::abs(xin));
  double proto0 = (int32_t)bench.read(car_proto(0, 0));
  double worst = 0.0;
  for (int d = -24; d <= 23; d++) {
    int index = ((((1500 * d) & 0xFFFF) + 128) >> 8) & 255;
    double h = (int32_t)bench.read(car_proto(0, std::abs(d)));
    std::complex<double> table(std::round(32767.0 * std::cos(2 * M_PI * index / 256.0)),
                               std::round(32767.0 * std::sin(2 * M_PI * index / 256.0)));
    std::complex<double> pulse = d == 0 ? 1.0 : 2.0 * h * table / (proto0 * 65536.0);
    std::complex<double> expect = (d == 0 ? xin : 0.0) - e * pulse;
    worst = std::max(worst, std::abs(expect - std::complex<double>(y[100 + d].i, y[100 + d].q)));
  }
  check(worst <= 3.0, fmt("lone peak: pulse shape within 3 LSB of the bank formula (worst %ld)", std::lround(worst)));
  bool quiet = true;
  for (int n = 0; n < 400; n++)
    if ((n < 76 || n > 123) && (y[n].i != 0 || y[n].q != 0)) quiet = false;
  check(quiet, "lone peak: no contribution outside n0-24 .. n0+23");
}

void test_plateau() {
  Bench bench;
  const uint32_t a1 = 12000;
  program_carrier(bench, 0, a1, 30000);
  commit_and_wait(bench);

  // Two equal samples: the later one is the peak
  std::vector<HldIq> x(300, HldIq{0, 0});
  x[100] = {18000, 0};
  x[101] = {18000, 0};
  std::vector<HldIq> y = run_sequence(bench, x);
  if (y.size() != x.size()) {
    check(false, "plateau: all samples out");
    return;
  }
  check(bench.read(kPulse1) == 1, "plateau: one peak");
  check(std::fabs(magnitude(y[101]) - a1) <= 2.0 && std::fabs(magnitude(y[100]) - a1) > 2.0,
        "plateau: p(n) >= p(n-1) places the peak on the later sample");
}

void test_clip_fallback() {
  Bench bench;
  const uint32_t a1 = 12000;
  program_carrier(bench, 0, a1, 30000);
  commit_and_wait(bench);

  // Eight peaks two samples apart, the ninth 47 samples after the first, a tenth after the first generator frees
  std::vector<HldIq> x(600, HldIq{0, 0});
  const int n0 = 100;
  for (int p = 0; p < 8; p++) x[n0 + 2 * p] = {16000 + 100 * p, 3000};
  x[n0 + 47] = {-9000, 17000};
  x[n0 + 73] = {15000, 15000};
  x[n0 + 400] = {30000, 0};
  std::vector<HldIq> y = run_sequence(bench, x);
  if (y.size() != x.size()) {
    check(false, "clip: all samples out");
    return;
  }
  check(bench.read(kClip1) == 1, fmt("clip: one clipped peak (got %ld)", bench.read(kClip1)));
  check(bench.read(kPulse1) == 10, fmt("clip: ten generator allocations (got %ld)", bench.read(kPulse1)));
  check(std::fabs(magnitude(y[n0 + 47]) - a1) <= 2.0, "clip: clipped peak on the threshold within 2 LSB");
  check(y[n0 + 46].i == 0 && y[n0 + 48].i == 0 && y[n0 + 46].q == 0 && y[n0 + 48].q == 0,
        "clip: clip touches the peak sample alone");
}

// ============================================================================
// Carrier switch at s_sw
// ============================================================================
void test_switch() {
  Bench bench;
  const uint32_t a1 = 12000;
  program_carrier(bench, 0, a1, 30000);
  bench.path_reset();

  // Commit after 300 advances, peaks every 64 samples
  std::vector<HldIq> x(2000, HldIq{0, 0});
  for (int n = 32; n < 2000; n += 64) x[n] = {20000, 0};
  uint32_t s_sw = 0;
  size_t k = 0;
  bool committed = false;
  while (bench.output.size() < x.size() && bench.model.clock_count() < 10000) {
    if (!committed && bench.model.clock_count() == 300) {
      s_sw = bench.read(kIndex) + 512;
      committed = bench.model.reg_write(kCommit, 1);
    }
    size_t before = bench.accepted.size();
    bench.step(k < x.size(), k < x.size() ? x[k] : HldIq{0, 0}, true);
    if (bench.accepted.size() != before) k++;
  }
  check(committed && bench.read(kSwitch) == s_sw, "switch: commit accepted with s_sw = s_c + 512");

  // Accepted sample j has index j + 1 (the first advance after the reset inserts an empty)
  bool old_ok = true, new_ok = true;
  for (size_t j = 0; j < bench.output.size(); j++) {
    if (x[j].i == 0) continue;
    uint32_t s = (uint32_t)j + 1;
    bool after = (int32_t)(s - s_sw) >= 0;
    double mag = magnitude(bench.output[j].dac0);
    if (!after && mag != 20000.0) old_ok = false;
    if (after && std::fabs(mag - a1) > 2.0) new_ok = false;
  }
  check(old_ok, "switch: peaks before s_sw use the old (null) bank");
  check(new_ok, "switch: peaks from s_sw on use the new bank");
}

// ============================================================================
// Boundary rule and swap
// ============================================================================
void load_half_bank(Bench& bench) {
  bench.write(kTermCfg, 1);
  for (int i = 0; i < 64; i++) {
    bench.write(kLutStage, 32768);
    bench.write(kLut + 4 * i, 0);
  }
}

void run_swap(uint32_t period, uint32_t offset, bool on_boundary) {
  Bench bench;
  load_half_bank(bench);
  bench.write(kPeriod, period);
  bench.write(kOffset, offset);
  bench.path_reset();

  std::mt19937 rng(4);
  std::uniform_int_distribution<int> value(-12000, 12000);
  std::vector<HldIq> x;
  for (int n = 0; n < 1500; n++) x.push_back({value(rng), value(rng)});

  size_t k = 0;
  uint32_t armed_at = 0;
  bool armed = false;
  int blocked_clocks = 0;
  bool blocked_refused = true;
  long swap_clock = -1;
  while (bench.output.size() < x.size() && bench.model.clock_count() < 10000) {
    uint32_t s = bench.read(kIndex);
    // Arm in a chosen clock, optionally the clock of a boundary beat
    if (!armed && s >= 400 && (!on_boundary || (s + 103) % period == offset)) {
      armed_at = s;
      armed = bench.model.reg_write(kSwapReq, 1);
    } else if (armed && bench.model.events().swap_done && swap_clock < 0) {
      swap_clock = (long)bench.model.clock_count();
    }
    if (armed && swap_clock < 0 && bench.model.clock_count() > 0 && (bench.read(kStatus) & 0x8)) {
      if (bench.model.reg_write(kSwapReq, 1)) blocked_refused = false;
    }
    if (swap_clock >= 0 && (bench.read(kStatus) & 0x10)) blocked_clocks++;
    size_t before = bench.accepted.size();
    bench.step(k < x.size(), k < x.size() ? x[k] : HldIq{0, 0}, true);
    if (bench.accepted.size() != before) k++;
  }

  std::string tag = fmt(" (period %ld, offset %ld, write on boundary %ld)", period, offset, on_boundary);
  uint32_t swap_index = bench.read(kSwapIndex);
  check(armed, "swap: SWAP_REQ accepted" + tag);
  check(blocked_refused, "swap: SWAP_REQ refused while armed" + tag);
  check((swap_index + 103) % period == offset, "swap: swap beat is a boundary beat" + tag);
  uint32_t first = armed_at + 1 - 103;
  while ((first + 103) % period != offset) first++;
  check(swap_index == first, fmt("swap: first boundary after the write (index %ld, expected %ld)", swap_index, first) + tag);
  check(blocked_clocks == 16, fmt("swap: writes blocked for 16 advances after the swap (got %ld)", blocked_clocks) + tag);

  uint32_t status = bench.read(kStatus);
  check((status & 0x2) && (status & 0x4) && !(status & 0x8), "swap: bank 1 selected, valid, not armed" + tag);

  bool before_ok = true, after_ok = true;
  for (size_t j = 0; j < bench.output.size(); j++) {
    uint32_t s = (uint32_t)j + 1;
    const HldIq& in = x[j];
    const HldIq& out = bench.output[j].dac0;
    if (s < swap_index) {
      if (out.i != in.i || out.q != in.q) before_ok = false;
    } else {
      // LUT value 0.5 with round half up
      if (out.i != (int32_t)std::floor((in.i + 1) / 2.0) || out.q != (int32_t)std::floor((in.q + 1) / 2.0))
        after_ok = false;
    }
  }
  check(before_ok, "swap: beats before the swap beat use the invalid bank (identity)" + tag);
  check(after_ok, "swap: beats from the swap beat on use the new bank" + tag);
}

void test_swap() {
  run_swap(10, 3, false);
  run_swap(10, 3, true);
  run_swap(1, 0, false);
  run_swap(7, 6, true);

  // Offset not below the period: never a boundary
  Bench bench;
  bench.write(kPeriod, 4);
  bench.write(kOffset, 4);
  bench.write(kSwapReq, 1);
  bench.idle(300);
  check(bench.read(kStatus) & 0x8, "swap: offset >= period never takes the swap");
  check(!bench.model.reg_write(kTermCfg, 1), "swap: term write refused while armed");
  check(bench.write(kPeriod, 0), "swap: boundary write accepted while armed");
  bench.idle(10);
  check(bench.read(kStatus) & 0x8, "swap: offset 4 is never reached with period 0");
  bench.write(kOffset, 0);
  bench.idle(1);
  check(!(bench.read(kStatus) & 0x8), "swap: period 0 acts as 1 with offset 0");
}

// ============================================================================
// Registers
// ============================================================================
void test_registers() {
  Bench bench;
  uint32_t data = 0;
  check(bench.read(kPeriod) == 1 && bench.read(kOffset) == 0 && bench.read(kStatus) == 0, "regs: reset values");

  const uint32_t unmapped[] = {0x034, 0x038, 0x03C, 0x04C, 0x05C, 0x06C, 0x070, 0x164, 0x17C, 0x1E4, 0x220, 0x244, 0x7FC};
  bool all_refused = true;
  for (uint32_t offset : unmapped)
    if (bench.model.reg_read(offset, &data) || bench.model.reg_write(offset, 0)) all_refused = false;
  check(all_refused, "regs: unmapped offsets answer SLVERR");

  const uint32_t read_only[] = {kStatus, kIndex, kSwapIndex, kSwitch};
  bool ro_refused = true;
  for (uint32_t offset : read_only)
    if (bench.model.reg_write(offset, 0)) ro_refused = false;
  check(ro_refused, "regs: writes to read-only registers answer SLVERR");
  check(!bench.model.reg_read(kLut + 0x104, &data), "regs: LUT window read answers SLVERR");
  check(bench.model.reg_read(kSwapReq, &data) && data == 0, "regs: SWAP_REQ reads 0");
  check(bench.model.reg_read(kCommit, &data) && data == 0, "regs: CFR_COMMIT reads 0");

  bench.write(car_freq(1), 0xFFFF8001);
  check(bench.read(car_freq(1)) == 0xFFFF8001, "regs: CAR_FREQ reads back sign-extended");
  bench.write(car_proto(1, 24), 0x0001FFFE);
  check(bench.read(car_proto(1, 24)) == 0xFFFFFFFE, "regs: CAR_PROTO reads back sign-extended");
  bench.write(kThresh2, 0xFFFFFFFF);
  check(bench.read(kThresh2) == 0x7FFF, "regs: reserved bits read 0");
  bench.write(car_weight(0) | 3, 0x12345);
  check(bench.read(car_weight(0)) == 0x2345, "regs: low address bits ignored");

  // Read in the clock of a write sees the old value
  check(bench.model.reg_write(kOffset, 5), "regs: BOUNDARY_OFFSET write");
  uint32_t old_value = 99;
  bench.model.reg_read(kOffset, &old_value);
  bench.idle(1);
  check(old_value == 0 && bench.read(kOffset) == 5, "regs: write takes effect from the next clock");

  // Counter clear with an event in the same clock
  bench.idle(20);
  check(bench.read(kUnderflow) >= 20, "regs: underflow counts empty insertions");
  bench.write(kUnderflow, 0);
  check(bench.read(kUnderflow) == 1, "regs: clear with an event in the clock of the write reads 1");

  // Term configuration addresses the inactive bank
  bench.write(kTermCfg + 8, 0xFF);
  check(bench.read(kTermCfg + 8) == 0x1F, "regs: DPD_TERM_CFG field width");
}

// ============================================================================
// Path reset
// ============================================================================
void test_path_reset() {
  Bench bench;
  program_carrier(bench, 0, 12000, 30000);
  commit_and_wait(bench);
  bench.write(kPeriod, 1000);
  bench.write(kOffset, 999);
  bench.write(kSwapReq, 1);
  program_carrier(bench, 0, 11000, 30000);
  bench.write(kCommit, 1);
  check(bench.read(kStatus) & 0x80, "reset: commit pending before the reset");

  std::mt19937 rng(5);
  std::uniform_int_distribution<int> value(-12000, 12000);
  for (int t = 0; t < 200; t++) bench.step(true, {value(rng), value(rng)}, true);

  bench.model.reg_write(kPathCtrl, 1);
  bench.step(true, {1, 1}, true);
  bool low = true;
  for (int t = 0; t < 10; t++) {
    HldPathPortsOut out = bench.step(true, {1, 1}, true);
    if (out.tx_tready || out.dac_tvalid) low = false;
  }
  check(low, "reset: tready and tvalid low while PATH_CTRL.RESET is 1");
  uint32_t status = bench.read(kStatus);
  check((status & 0x1) && !(status & 0x80), "reset: RESET_ACTIVE and commit cancelled");
  check((status & 0x8), "reset: armed swap kept");
  check((status & 0x20) && (status & 0x40), "reset: active pulse bank kept");
  check(bench.read(kIndex) == 0 && bench.read(kUnderflow) == 0 && bench.read(kPulse1) == 0, "reset: index and counters cleared");
  check(bench.model.pulse_bank(0).null, "reset: bank being built becomes null");

  bench.model.reg_write(kPathCtrl, 0);
  bench.step(false, {0, 0}, true);
  check(bench.model.outputs().tx_tready, "reset: tready is 1 in the first clock after the reset");
  bench.accept_clock.clear();
  bench.accepted.clear();
  bench.output.clear();
  for (int t = 0; t < 1200; t++) bench.step(t < 100, {value(rng), value(rng)}, true);
  bool latency = bench.output.size() == 100;
  for (size_t k = 0; latency && k < 100; k++) latency = bench.output[k].clock == bench.accept_clock[k] + 122;
  check(latency, "reset: 122-clock latency after a path reset");
  check(bench.read(kSwapIndex) == (uint32_t)(999 - 103), "reset: armed swap takes the first boundary after the reset");
}

// ============================================================================
// Fixed point against double precision
// ============================================================================
void test_waveform(const char* case_dir) {
  HldCase input;
  std::string error = hld_load_case(case_dir, &input);
  check(error.empty(), std::string("waveform: load ") + case_dir + " " + error);
  if (!error.empty()) return;

  HldFixedRun fixed;
  error = hld_run_fixed(input, &fixed);
  check(error.empty(), "waveform: fixed-point run " + error);
  if (!error.empty()) return;

  std::vector<HldComplex> x;
  for (const HldIq& s : input.input) x.emplace_back(s.i, s.q);
  HldDoubleModel model(hld_double_config(input.shadow));
  HldDoubleStats stats;
  std::vector<HldComplex> v = model.run(x, &stats);

  double err = 0.0, sig = 0.0;
  for (size_t k = 0; k < x.size(); k++) {
    HldComplex a(fixed.dac0[k].i, fixed.dac0[k].q), b(fixed.dac1[k].i, fixed.dac1[k].q);
    err += std::norm(a - v[2 * k]) + std::norm(b - v[2 * k + 1]);
    sig += std::norm(v[2 * k]) + std::norm(v[2 * k + 1]);
  }
  double nmse = 10.0 * std::log10(err / sig);
  std::printf("waveform %s: fixed against double NMSE %.1f dB, pulses %u/%llu and %u/%llu\n", case_dir, nmse,
              fixed.pulses[0], (unsigned long long)stats.pulses[0], fixed.pulses[1],
              (unsigned long long)stats.pulses[1]);
  check(nmse <= -40.0, "waveform: fixed and double outputs agree within -40 dB NMSE");
  long diff = std::labs((long)fixed.pulses[0] - (long)stats.pulses[0]);
  check(diff * 100 <= (long)stats.pulses[0], "waveform: stage 1 pulse counts agree within 1 %");
}

}  // namespace

int main(int argc, char** argv) {
  test_latency_identity();
  test_backpressure();
  test_pulse_bank();
  test_cordic();
  test_known_answers();
  test_plateau();
  test_lone_peak();
  test_clip_fallback();
  test_switch();
  test_swap();
  test_registers();
  test_path_reset();
  if (argc < 2) check(false, "waveform: no case folder given");
  for (int k = 1; k < argc; k++) test_waveform(argv[k]);

  std::printf("model_selftest: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed == 0 ? 0 : 1;
}
