// ============================================================================
// hld_tb_obs.h : PA chain, observation switch and measurements
// ============================================================================

#ifndef HLD_TB_OBS_H
#define HLD_TB_OBS_H

#include <complex>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "hld_tb_types.h"

#if HLD_TB_HAVE_PA
#include "hld_pa_model.h"
#define HLD_TB_HAVE_PA_CHAIN 1
#else
#define HLD_TB_HAVE_PA_CHAIN 0
using HldCx = std::complex<double>;
#endif

// ----------------------------------------------------------------------------
// Observation chain
// ----------------------------------------------------------------------------
// Each DAC stream feeds the PA of its path. The receiver of the PA model
// selects the path named by obs_path_sel, and a cable delay brings the ADC
// beat to the observation port.
struct HldObsChain {
  bool enabled = false;

  // per-path faults, applied while the path is selected
  bool vanish[4] = {false, false, false, false};
  double overdrive[4] = {1.0, 1.0, 1.0, 1.0};

  // operating point of the PA models (mild or hard) and a step of the loop
  // delay in DAC samples, both taken by set_pa and setup
  int point = 0;
  double delay_step[4] = {0.0, 0.0, 0.0, 0.0};

  // clocks between the receiver and the port, chosen so that the default
  // ENG_OBS_OFFSET puts the lag near the middle of its range
  int cable_delay = 46;
  double valid = 1.0;

  // called at the start of every clock with the switch position and the
  // clocks since it last changed
  std::function<void(int64_t clock, uint32_t sel, int64_t since_switch)> on_clock;

  // records of one path at the DAC rate: actuator input (model tap) and the
  // PA output after the loop delay
  bool recording[4] = {false, false, false, false};
  std::vector<HldCx> taps[4];
  std::vector<uint32_t> tap_index[4];
  std::vector<HldCx> pa_out[4];

  // clock of every change of the switch and the new position
  std::vector<std::pair<int64_t, uint32_t>> switches;

  explicit HldObsChain(uint64_t seed);
  ~HldObsChain();
  bool available() const { return HLD_TB_HAVE_PA_CHAIN; }

  // gmp: the PA models of the four paths, otherwise their linear part alone
  void setup(bool gmp, double transient_samples = 120.0);
  void set_pa(int path, bool gmp, double gain_scale = 1.0, double phase = 0.0);
  HldObsPortsIn output() const;
  void clock(int64_t now, const bool beat[4], const HldIq s0[4], const HldIq s1[4], uint32_t sel);
  void record_tap(int path, const HldIq lane[2], uint32_t index = 0);
  // clocks between the receiver and the port, the line restarts empty
  void set_cable_delay(int clocks);
  uint64_t saturated() const;

 private:
  struct Parts;
  std::unique_ptr<Parts> parts_;
  std::mt19937_64 rng_;
  std::vector<HldObsPortsIn> line_;
  size_t line_head_ = 0;
  uint32_t sel_ = 0;
  int64_t since_switch_ = int64_t(1) << 40;
};

// ----------------------------------------------------------------------------
// Measurements
// ----------------------------------------------------------------------------
// worse adjacent channel ratio in dB, channels of width bw at 0 and +/- bw,
// Welch estimate with a Hann window
double hld_tb_aclr_db(const std::vector<HldCx>& x, double fs, double bw);

// Output NMSE in dB: y against the best fit by kHldTbNmseTaps consecutive
// lags of u, placed anywhere in 0 .. max_lag. lag is the centre of the best
// placement, and inside is false when it touches an end of the range.
const int kHldTbNmseTaps = 5;

struct HldTbNmse {
  double db = 0.0;
  int lag = -1;
  bool inside = false;
};

HldTbNmse hld_tb_nmse(const std::vector<HldCx>& u, const std::vector<HldCx>& y, int max_lag);

// periodic multitone of n samples with tones up to edge_hz, scaled to rms,
// crest-limited to papr_db over the rms by clipping and filtering when given
std::vector<HldIq> hld_tb_multitone(uint64_t seed, int n, double fs, double edge_hz, double rms, double papr_db = 0.0);

#endif
