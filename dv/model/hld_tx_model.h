// ============================================================================
// hld_tx_model.h : fixed-point transaction model of one path
// ============================================================================

#ifndef HLD_TX_MODEL_H
#define HLD_TX_MODEL_H

#include <cstdint>
#include <memory>
#include <vector>

// ----------------------------------------------------------------------------
// Port types
// ----------------------------------------------------------------------------
struct HldIq {
  int32_t i;
  int32_t q;
};

struct HldPathPortsIn {
  bool tx_tvalid;
  HldIq tx_tdata;
  bool dac_tready;
};

struct HldPathPortsOut {
  bool tx_tready;
  bool dac_tvalid;
  HldIq dac0;
  HldIq dac1;
};

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int kHldPulseLen      = 48;
constexpr int kHldPulseCentre   = 24;
constexpr int kHldProtoLen      = 25;
constexpr int kHldNumCarriers   = 2;
constexpr int kHldNumGenerators = 8;
constexpr int kHldDpdTerms      = 8;
constexpr int kHldLutDepth      = 64;
constexpr int kHldStageLatency  = 45;
constexpr int kHldHbLatency     = 12;
constexpr int kHldDpdLatency    = 16;
constexpr int kHldDpdEntry      = 103;
constexpr int kHldOutSlice      = 120;
constexpr int kHldDpdDrain      = 16;
constexpr uint32_t kHldSwitchDelay = 512;

extern const int32_t kHldHalfbandCoef[6];

// ----------------------------------------------------------------------------
// Arithmetic helpers
// ----------------------------------------------------------------------------
inline int64_t hld_asr(int64_t value, int shift) {
  return value >= 0 ? (value >> shift) : -((-value + ((int64_t)1 << shift) - 1) >> shift);
}
int32_t hld_sat16(int64_t value);
int32_t hld_sat18(int64_t value);
int32_t hld_sext(uint32_t value, int bits);
uint32_t hld_isqrt(uint64_t value);
int32_t hld_cos_table(int index);
int32_t hld_sin_table(int index);

// CORDIC excess of section 4.1 at scale 4
void hld_cordic_excess(int32_t i, int32_t q, uint32_t thresh, int64_t* e_re, int64_t* e_im);

// ----------------------------------------------------------------------------
// Configuration records
// ----------------------------------------------------------------------------
struct HldCarrierShadow {
  bool enable = false;
  int32_t freq = 0;
  uint32_t weight = 0;
  int32_t proto[kHldProtoLen] = {};
};

struct HldCfrShadow {
  uint32_t thresh[2] = {0, 0};
  HldCarrierShadow carrier[kHldNumCarriers];
};

struct HldPulseBank {
  bool null = true;
  uint32_t thresh[2] = {0, 0};
  int32_t re[kHldPulseLen] = {};
  int32_t im[kHldPulseLen] = {};
};

struct HldDpdBank {
  bool valid = false;
  uint32_t term_cfg[kHldDpdTerms] = {};
  int32_t lut_i[kHldDpdTerms][kHldLutDepth] = {};
  int32_t lut_q[kHldDpdTerms][kHldLutDepth] = {};
};

HldPulseBank hld_build_pulse_bank(const HldCfrShadow& shadow);

struct HldPathEvents {
  bool swap_done = false;
  bool cfr_switch = false;
  bool cfr_clip = false;
  bool underflow = false;
  bool pulse[2] = {false, false};
  bool clip[2] = {false, false};
};

// ----------------------------------------------------------------------------
// Pipeline units
// ----------------------------------------------------------------------------
using HldBankRef = std::shared_ptr<const HldPulseBank>;

struct HldSample {
  HldIq iq = {0, 0};
  bool empty = true;
  HldBankRef bank;
};

class HldCfrStageModel {
 public:
  explicit HldCfrStageModel(int stage = 0);
  void clear();
  HldSample push(const HldSample& in);
  bool pulse_event() const { return pulse_event_; }
  bool clip_event() const { return clip_event_; }

 private:
  static constexpr int kRing = 128;

  struct Generator {
    bool used = false;
    int64_t peak = 0;
  };

  int stage_;
  int64_t count_ = 0;
  HldSample ring_[kRing];
  int64_t power_[kRing] = {};
  int64_t acc_re_[kRing] = {};
  int64_t acc_im_[kRing] = {};
  Generator gen_[kHldNumGenerators];
  bool pulse_event_ = false;
  bool clip_event_ = false;
};

struct HldBeat {
  HldIq lane[2] = {{0, 0}, {0, 0}};
  bool empty = true;
};

class HldHalfbandModel {
 public:
  HldHalfbandModel() { clear(); }
  void clear();
  HldBeat push(const HldSample& in);

 private:
  static constexpr int kRing = 32;
  int64_t count_ = 0;
  HldIq x_[kRing];
  bool empty_[kRing];
};

class HldActuatorModel {
 public:
  HldActuatorModel() { clear(); }
  void clear();
  HldBeat process(const HldBeat& in, const HldDpdBank& bank);

 private:
  HldIq u_[4];
  uint32_t idx_[4];
};

// Beat at the actuator input, as the engine sees it
struct HldTap {
  bool adv = false;
  bool real = false;
  bool swap_armed = false;
  int bank = 0;
  uint32_t index = 0;
  HldIq lane[2] = {{0, 0}, {0, 0}};
};

// ----------------------------------------------------------------------------
// Path model
// ----------------------------------------------------------------------------
class HldTxPathModel {
 public:
  HldTxPathModel();
  void rst();
  HldPathPortsOut outputs() const;
  bool reg_write(uint32_t offset, uint32_t data);
  bool reg_read(uint32_t offset, uint32_t* data) const;
  void clock(const HldPathPortsIn& in);
  uint64_t clock_count() const;

  // Inspection
  // Events of the last clock. A peak is counted in the advance in which the sample after it enters its
  // stage. Final counts are exact, but the clock of each increment is this model's own choice.
  const HldPathEvents& events() const { return events_; }
  const HldPulseBank& pulse_bank(int bank) const { return *pulse_bank_[bank & 1]; }
  int pulse_bank_active() const { return cfr_bank_; }
  const HldDpdBank& dpd_bank(int bank) const { return dpd_bank_[bank & 1]; }
  int dpd_select() const { return dpd_sel_; }
  bool path_reset() const { return path_reset_; }
  uint32_t in_count() const { return in_count_; }
  uint32_t out_count() const { return out_count_; }
  bool advance_enable() const { return !path_reset_ && out_count_ < 2; }

  // Engine side
  // The tap of the last clock(). swap_armed is the state at the start of that clock, so a beat that took
  // a swap still shows it armed.
  const HldTap& tap() const { return tap_; }
  bool swap_armed() const { return swap_armed_; }
  bool write_blocked() const { return dpd_blocked(); }
  bool engine_load_term(int term, uint32_t cfg);
  bool engine_load_lut(int term, int entry, int32_t re, int32_t im);
  bool engine_arm_swap();
  void set_engine_owned(bool owned) { engine_owned_ = owned; }
  bool engine_owned() const { return engine_owned_; }
  // A software swap request taken during the hold is armed when the hold is released
  void set_swap_hold(bool hold);
  bool swap_held() const { return swap_held_; }
  void set_mode_status(uint32_t requested, uint32_t effective);

 private:
  struct PendingWrite {
    uint32_t offset;
    uint32_t data;
    uint32_t index;
  };

  void clear_path();
  void advance(bool take, const HldIq& sample);
  void apply_write(const PendingWrite& write);
  uint32_t status() const;
  bool dpd_blocked() const { return swap_armed_ || drain_ > 0; }

  static void count_event(uint32_t* counter, bool event);

  uint64_t clock_count_ = 0;

  // Registers
  bool path_reset_ = false;
  uint32_t boundary_period_ = 1;
  uint32_t boundary_offset_ = 0;
  uint32_t sample_index_ = 0;
  uint32_t swap_index_ = 0;
  uint32_t switch_index_ = 0;
  uint32_t underflow_count_ = 0;
  uint32_t pulse_count_[2] = {0, 0};
  // Pulse and clip events wait here from the peak decision (sample n + 1 in
  // the stage) to the counting advance (sample n + 15 in the stage)
  static constexpr int kEventDelay = 14;
  uint8_t event_line_[2][kEventDelay] = {};
  uint32_t clip_count_[2] = {0, 0};
  HldCfrShadow shadow_;
  uint32_t lut_stage_ = 0;

  // Pulse banks and carrier commit
  std::shared_ptr<const HldPulseBank> pulse_bank_[2];
  int cfr_bank_ = 0;
  bool commit_pending_ = false;
  uint32_t commit_switch_ = 0;

  // Predistortion banks and swap
  HldDpdBank dpd_bank_[2];
  int dpd_sel_ = 0;
  bool swap_armed_ = false;
  uint32_t drain_ = 0;
  uint32_t boundary_count_ = 0;

  // Slices
  HldIq in_slice_[2];
  uint32_t in_count_ = 0;
  HldBeat out_slice_[2];
  uint32_t out_count_ = 0;

  // Pipeline
  uint64_t advance_count_ = 0;
  HldSample input_reg_;
  HldCfrStageModel stage_[2];
  HldHalfbandModel halfband_;
  HldActuatorModel actuator_;
  HldBeat delay_[kHldOutSlice - kHldDpdEntry];

  std::vector<PendingWrite> pending_;
  HldPathEvents events_;

  // Engine hooks
  HldTap tap_;
  bool engine_owned_ = false;
  bool swap_hold_ = false;
  bool swap_held_ = false;
  uint32_t mode_req_ = 0;
  uint32_t mode_ = 0;
};

#endif
