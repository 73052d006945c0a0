// ============================================================================
// hld_pa_model.h : power amplifier and observation receiver models
// ============================================================================

#ifndef HLD_PA_MODEL_H
#define HLD_PA_MODEL_H

#include <complex>
#include <cstdint>
#include <deque>
#include <vector>

#include "hld_tx_model.h"

using HldCx = std::complex<double>;

// ----------------------------------------------------------------------------
// Signal helpers
// ----------------------------------------------------------------------------
void hld_fft(std::vector<HldCx>* data, bool inverse);

// Band-limited complex noise, periodic in its length (a power of two), scaled to the given RMS
std::vector<HldCx> hld_band_noise(int length, double band, double rms, uint32_t seed);

// Crest limit by repeated clipping and filtering to the band, the RMS kept. band is the one-sided edge in
// units of the sample rate and papr_db the clipping level over the RMS.
void hld_crest_limit(std::vector<HldCx>* signal, double band, double papr_db, int rounds);

// Adjacent channel ratio in dB: worst of the two adjacent bands against the main band, frequencies in
// units of the sample rate
double hld_aclr_db(const std::vector<HldCx>& signal, double main_edge, double adjacent_low, double adjacent_high);

// ----------------------------------------------------------------------------
// PA with generalized memory polynomial and loop delay
// ----------------------------------------------------------------------------
struct HldPaParams {
  // coef[k - 1][m] multiplies x(n - m) * |x(n - m)|^(k - 1), orders k = 1 .. 7, memory m = 0 .. 2
  HldCx coef[7][3];
  // lagging envelope terms: lag[k - 1] multiplies x(n) * |x(n - 1)|^(k - 1)
  HldCx lag[7];
  double loop_delay = 30.0;
  HldCx loop_gain = HldCx(0.9, 0.0);
  // Input drive: the polynomial sees drive * x and its output is divided by drive, so the small-signal
  // gain stays and the compression grows with the drive
  double drive = 1.0;
};

// Operating points of the harness PA models
enum HldPaPoint { kHldPaMild = 0, kHldPaHard = 1 };

HldPaParams hld_pa_params(int path, int point = kHldPaMild);

class HldPaPath {
 public:
  explicit HldPaPath(const HldPaParams& params = hld_pa_params(0));
  void reset();
  const HldPaParams& params() const { return params_; }

  // One PA sample, input at full scale 1.0
  HldCx amplify(const HldCx& x);
  // DAC beat of one clock, zeros when not valid
  void clock(bool valid, const HldIq& dac0, const HldIq& dac1);
  // PA output of this clock after the loop delay and gain, full scale 1.0
  HldCx delayed(int lane) const { return delayed_[lane]; }

  // Block form without delay, for spectra and the double-precision loop
  std::vector<HldCx> run(const std::vector<HldCx>& x) const;
  // Loop delay and gain of a block, causal windowed sinc
  std::vector<HldCx> delay_block(const std::vector<HldCx>& pa_out) const;

 private:
  HldCx push_delay(const HldCx& value);

  HldPaParams params_;
  HldCx history_[3];
  std::vector<HldCx> line_;
  size_t line_pos_ = 0;
  std::vector<double> taps_;
  int whole_ = 0;
  HldCx delayed_[2];
};

// ----------------------------------------------------------------------------
// Observation receiver: switch, mixer, ADC
// ----------------------------------------------------------------------------
class HldObsReceiver {
 public:
  HldObsReceiver();
  void reset();

  // Samples over which the switch output settles after a change of selection
  double settle_samples = 120.0;
  // Feedback gain, 0 makes the feedback vanish
  double feedback = 1.0;
  // Clocks with tvalid low, one in every gap_period clocks (0 for none)
  int gap_period = 0;
  // Mixer phase offset in radians
  double mixer_phase = 0.2;

  void clock(uint32_t path_sel, const HldPaPath* const paths[4], bool* valid, HldIq* obs0, HldIq* obs1);
  uint64_t saturated() const { return saturated_; }

 private:
  static int32_t adc(double value, uint64_t* saturated);

  uint32_t sel_ = 0;
  uint32_t previous_ = 0;
  double since_switch_ = 1e9;
  uint64_t clock_ = 0;
  uint64_t saturated_ = 0;
};

#endif
