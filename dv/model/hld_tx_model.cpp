// ============================================================================
// hld_tx_model.cpp : fixed-point transaction model of one path
// ============================================================================

#include "hld_tx_model.h"

#include <cmath>
#include <cstdlib>

const int32_t kHldHalfbandCoef[6] = {82377, -24393, 11479, -5541, 2387, -773};

// ============================================================================
// Arithmetic helpers
// ============================================================================
int32_t hld_sat16(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return (int32_t)value;
}

int32_t hld_sat18(int64_t value) {
  if (value > 131071) return 131071;
  if (value < -131072) return -131072;
  return (int32_t)value;
}

int32_t hld_sext(uint32_t value, int bits) {
  uint32_t mask = (bits >= 32) ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  uint32_t field = value & mask;
  uint32_t sign = 1u << (bits - 1);
  return (int32_t)((field ^ sign) - sign);
}

uint32_t hld_isqrt(uint64_t value) {
  uint64_t root = (uint64_t)std::sqrt((double)value);
  while (root * root > value) root--;
  while ((root + 1) * (root + 1) <= value) root++;
  return (uint32_t)root;
}

int32_t hld_cos_table(int index) {
  return (int32_t)std::lround(32767.0 * std::cos(2.0 * M_PI * (index & 255) / 256.0));
}

int32_t hld_sin_table(int index) {
  return (int32_t)std::lround(32767.0 * std::sin(2.0 * M_PI * (index & 255) / 256.0));
}

void hld_cordic_excess(int32_t i, int32_t q, uint32_t thresh, int64_t* e_re, int64_t* e_im) {
  int64_t x = 4 * (int64_t)i;
  int64_t y = 4 * (int64_t)q;
  int64_t u = ((int64_t)thresh * 39797 + (1 << 13)) >> 14;
  int64_t v = 0;

  bool neg = x < 0;
  if (neg) {
    x = -x;
    y = -y;
  }

  for (int k = 0; k < 16; k++) {
    int64_t x0 = x, y0 = y, u0 = u, v0 = v;
    if (y0 >= 0) {
      x = x0 + hld_asr(y0, k);
      y = y0 - hld_asr(x0, k);
      u = u0 - hld_asr(v0, k);
      v = v0 + hld_asr(u0, k);
    } else {
      x = x0 - hld_asr(y0, k);
      y = y0 + hld_asr(x0, k);
      u = u0 + hld_asr(v0, k);
      v = v0 - hld_asr(u0, k);
    }
  }

  if (neg) {
    u = -u;
    v = -v;
  }
  *e_re = 4 * (int64_t)i - u;
  *e_im = 4 * (int64_t)q - v;
}

// ============================================================================
// Pulse bank computation
// ============================================================================
HldPulseBank hld_build_pulse_bank(const HldCfrShadow& shadow) {
  HldPulseBank bank;
  bank.thresh[0] = shadow.thresh[0] & 0x7FFF;
  bank.thresh[1] = shadow.thresh[1] & 0x7FFF;

  // Normalisation
  int64_t denom = 0;
  bool any = false;
  for (const HldCarrierShadow& car : shadow.carrier) {
    if (!car.enable) continue;
    any = true;
    denom += (int64_t)car.weight * car.proto[0];
  }
  if (!any || denom <= 0) {
    bank.null = true;
    return bank;
  }
  bank.null = false;

  uint64_t weight[kHldNumCarriers] = {0, 0};
  for (int c = 0; c < kHldNumCarriers; c++) {
    if (!shadow.carrier[c].enable) continue;
    __int128 w = ((__int128)shadow.carrier[c].weight << 32) / denom;
    weight[c] = w > (__int128)0xFFFFFFFFu ? 0xFFFFFFFFu : (uint64_t)w;
  }

  // Pulse taps
  for (int k = 0; k < kHldPulseLen; k++) {
    int d = k - kHldPulseCentre;
    __int128 sum_re = 0, sum_im = 0;
    for (int c = 0; c < kHldNumCarriers; c++) {
      const HldCarrierShadow& car = shadow.carrier[c];
      if (!car.enable) continue;
      int32_t h = car.proto[std::abs(d)];
      uint32_t phase = (uint32_t)(car.freq * d) & 0xFFFFu;
      int index = (int)(((phase + 128) >> 8) & 255);
      sum_re += (__int128)weight[c] * h * hld_cos_table(index);
      sum_im += (__int128)weight[c] * h * hld_sin_table(index);
    }
    sum_re += (__int128)1 << 30;
    sum_im += (__int128)1 << 30;
    // floor shift on 128 bits
    __int128 q_re = sum_re >= 0 ? (sum_re >> 31) : -((-sum_re + (((__int128)1 << 31) - 1)) >> 31);
    __int128 q_im = sum_im >= 0 ? (sum_im >> 31) : -((-sum_im + (((__int128)1 << 31) - 1)) >> 31);
    bank.re[k] = hld_sat18((int64_t)q_re);
    bank.im[k] = hld_sat18((int64_t)q_im);
  }
  bank.re[kHldPulseCentre] = 65536;
  bank.im[kHldPulseCentre] = 0;
  return bank;
}

// ============================================================================
// Crest reduction stage
// ============================================================================
HldCfrStageModel::HldCfrStageModel(int stage) : stage_(stage) { clear(); }

void HldCfrStageModel::clear() {
  // Start the running index one ring ahead so that earlier slots read as empty
  count_ = 2 * kRing;
  for (int k = 0; k < kRing; k++) {
    ring_[k] = HldSample();
    power_[k] = 0;
    acc_re_[k] = 0;
    acc_im_[k] = 0;
  }
  for (Generator& gen : gen_) gen = Generator();
  pulse_event_ = false;
  clip_event_ = false;
}

HldSample HldCfrStageModel::push(const HldSample& in) {
  pulse_event_ = false;
  clip_event_ = false;

  // Store input
  int64_t k = count_++;
  int slot = (int)(k % kRing);
  ring_[slot] = in;
  if (in.empty) ring_[slot].iq = {0, 0};
  power_[slot] = (int64_t)ring_[slot].iq.i * ring_[slot].iq.i + (int64_t)ring_[slot].iq.q * ring_[slot].iq.q;

  // Peak detection at k-1
  int64_t n = k - 1;
  int sn = (int)(n % kRing);
  const HldSample& cand = ring_[sn];
  if (!cand.empty && cand.bank && !cand.bank->null) {
    uint32_t thresh = cand.bank->thresh[stage_];
    int64_t p = power_[sn];
    int64_t p_prev = power_[(n - 1) % kRing];
    int64_t p_next = power_[slot];
    if (thresh != 0 && p > (int64_t)thresh * thresh && p >= p_prev && p > p_next) {
      int64_t e_re, e_im;
      hld_cordic_excess(cand.iq.i, cand.iq.q, thresh, &e_re, &e_im);

      int free_gen = -1;
      for (int g = 0; g < kHldNumGenerators; g++) {
        if (!gen_[g].used || n >= gen_[g].peak + kHldPulseLen) {
          free_gen = g;
          break;
        }
      }

      if (free_gen >= 0) {
        gen_[free_gen].used = true;
        gen_[free_gen].peak = n;
        pulse_event_ = true;
        const HldPulseBank& bank = *cand.bank;
        for (int j = 0; j < kHldPulseLen; j++) {
          int ms = (int)((n - kHldPulseCentre + j) % kRing);
          acc_re_[ms] += e_re * bank.re[j] - e_im * bank.im[j];
          acc_im_[ms] += e_re * bank.im[j] + e_im * bank.re[j];
        }
      } else {
        clip_event_ = true;
        acc_re_[sn] += e_re * 65536;
        acc_im_[sn] += e_im * 65536;
      }
    }
  }

  // Output of k-45
  int64_t m = k - kHldStageLatency;
  int sm = (int)(m % kRing);
  HldSample out = ring_[sm];
  if (out.empty) {
    out.iq = {0, 0};
  } else {
    out.iq.i = hld_sat16(hld_asr((int64_t)out.iq.i * (1 << 18) - acc_re_[sm] + (1 << 17), 18));
    out.iq.q = hld_sat16(hld_asr((int64_t)out.iq.q * (1 << 18) - acc_im_[sm] + (1 << 17), 18));
  }
  acc_re_[sm] = 0;
  acc_im_[sm] = 0;
  return out;
}

// ============================================================================
// Half-band interpolator
// ============================================================================
void HldHalfbandModel::clear() {
  count_ = 2 * kRing;
  for (int k = 0; k < kRing; k++) {
    x_[k] = {0, 0};
    empty_[k] = true;
  }
}

HldBeat HldHalfbandModel::push(const HldSample& in) {
  int64_t k = count_++;
  x_[k % kRing] = in.empty ? HldIq{0, 0} : in.iq;
  empty_[k % kRing] = in.empty;

  int64_t s = k - kHldHbLatency;
  HldBeat beat;
  beat.empty = empty_[s % kRing];
  if (beat.empty) return beat;

  int64_t sum_i = 0, sum_q = 0;
  for (int j = 0; j < 6; j++) {
    const HldIq& a = x_[(s - j) % kRing];
    const HldIq& b = x_[(s + 1 + j) % kRing];
    sum_i += (int64_t)kHldHalfbandCoef[j] * (a.i + b.i);
    sum_q += (int64_t)kHldHalfbandCoef[j] * (a.q + b.q);
  }
  beat.lane[0] = x_[s % kRing];
  beat.lane[1].i = hld_sat16(hld_asr(sum_i + (1 << 16), 17));
  beat.lane[1].q = hld_sat16(hld_asr(sum_q + (1 << 16), 17));
  return beat;
}

// ============================================================================
// Predistortion actuator
// ============================================================================
void HldActuatorModel::clear() {
  for (int k = 0; k < 4; k++) {
    u_[k] = {0, 0};
    idx_[k] = 0;
  }
}

HldBeat HldActuatorModel::process(const HldBeat& in, const HldDpdBank& bank) {
  HldBeat out;
  out.empty = in.empty;

  for (int lane = 0; lane < 2; lane++) {
    // History shift, u_[0] is u(n)
    for (int k = 3; k > 0; k--) {
      u_[k] = u_[k - 1];
      idx_[k] = idx_[k - 1];
    }
    u_[0] = in.empty ? HldIq{0, 0} : in.lane[lane];
    uint64_t mag = (uint64_t)((int64_t)u_[0].i * u_[0].i + (int64_t)u_[0].q * u_[0].q);
    uint32_t root = hld_isqrt(mag >> 18);
    idx_[0] = root > 63 ? 63 : root;

    if (in.empty) {
      out.lane[lane] = {0, 0};
      continue;
    }
    if (!bank.valid) {
      out.lane[lane] = u_[0];
      continue;
    }

    int64_t sum_i = 0, sum_q = 0;
    for (int t = 0; t < kHldDpdTerms; t++) {
      uint32_t cfg = bank.term_cfg[t];
      if (!(cfg & 1)) continue;
      int sig_delay = (cfg >> 1) & 3;
      int env_delay = (cfg >> 3) & 3;
      const HldIq& x = u_[sig_delay];
      uint32_t i = idx_[env_delay];
      int64_t lut_i = bank.lut_i[t][i];
      int64_t lut_q = bank.lut_q[t][i];
      sum_i += x.i * lut_i - x.q * lut_q;
      sum_q += x.i * lut_q + x.q * lut_i;
    }
    out.lane[lane].i = hld_sat16(hld_asr(sum_i + (1 << 15), 16));
    out.lane[lane].q = hld_sat16(hld_asr(sum_q + (1 << 15), 16));
  }
  return out;
}

// ============================================================================
// Path model
// ============================================================================
HldTxPathModel::HldTxPathModel() : stage_{HldCfrStageModel(0), HldCfrStageModel(1)} { rst(); }

void HldTxPathModel::rst() {
  clock_count_ = 0;
  path_reset_ = false;
  boundary_period_ = 1;
  boundary_offset_ = 0;
  swap_index_ = 0;
  switch_index_ = 0;
  shadow_ = HldCfrShadow();
  lut_stage_ = 0;

  auto null_bank = std::make_shared<const HldPulseBank>();
  pulse_bank_[0] = null_bank;
  pulse_bank_[1] = null_bank;
  cfr_bank_ = 0;
  commit_pending_ = false;

  dpd_bank_[0] = HldDpdBank();
  dpd_bank_[1] = HldDpdBank();
  dpd_sel_ = 0;
  swap_armed_ = false;

  clear_path();
  pending_.clear();
  events_ = HldPathEvents();

  tap_ = HldTap();
  engine_owned_ = false;
  swap_hold_ = false;
  swap_held_ = false;
  mode_req_ = 0;
  mode_ = 0;
}

void HldTxPathModel::clear_path() {
  sample_index_ = 0;
  underflow_count_ = 0;
  pulse_count_[0] = pulse_count_[1] = 0;
  clip_count_[0] = clip_count_[1] = 0;
  for (auto& line : event_line_)
    for (uint8_t& e : line) e = 0;
  drain_ = 0;
  boundary_count_ = 0;
  in_count_ = 0;
  out_count_ = 0;
  for (HldIq& e : in_slice_) e = {0, 0};
  for (HldBeat& b : out_slice_) b = HldBeat();

  if (commit_pending_) {
    commit_pending_ = false;
    pulse_bank_[cfr_bank_ ^ 1] = std::make_shared<const HldPulseBank>();
  }

  advance_count_ = 0;
  input_reg_ = HldSample();
  stage_[0].clear();
  stage_[1].clear();
  halfband_.clear();
  actuator_.clear();
  for (HldBeat& b : delay_) b = HldBeat();
}

uint64_t HldTxPathModel::clock_count() const { return clock_count_; }

HldPathPortsOut HldTxPathModel::outputs() const {
  HldPathPortsOut out;
  out.tx_tready = !path_reset_ && in_count_ < 2;
  out.dac_tvalid = !path_reset_ && out_count_ > 0;
  out.dac0 = out.dac_tvalid ? out_slice_[0].lane[0] : HldIq{0, 0};
  out.dac1 = out.dac_tvalid ? out_slice_[0].lane[1] : HldIq{0, 0};
  return out;
}

// ----------------------------------------------------------------------------
// Clock
// ----------------------------------------------------------------------------
void HldTxPathModel::count_event(uint32_t* counter, bool event) {
  if (event && *counter != 0xFFFFFFFFu) (*counter)++;
}

void HldTxPathModel::clock(const HldPathPortsIn& in) {
  events_ = HldPathEvents();
  tap_ = HldTap();
  tap_.swap_armed = swap_armed_;

  if (path_reset_) {
    clear_path();
  } else {
    bool accept = in.tx_tvalid && in_count_ < 2;
    bool pop = out_count_ > 0 && in.dac_tready;
    bool adv = out_count_ < 2;

    // Output slice pop before the pipeline writes
    if (pop) {
      out_slice_[0] = out_slice_[1];
      out_count_--;
    }

    if (adv) {
      bool take = in_count_ > 0;
      HldIq sample = in_slice_[0];
      if (take) {
        in_slice_[0] = in_slice_[1];
        in_count_--;
      }
      advance(take, sample);
    }

    if (accept) in_slice_[in_count_++] = in.tx_tdata;
  }

  for (const PendingWrite& write : pending_) apply_write(write);
  pending_.clear();
  clock_count_++;
}

void HldTxPathModel::advance(bool take, const HldIq& sample) {
  // Input register and units
  HldSample fresh;
  fresh.empty = !take;
  fresh.iq = take ? sample : HldIq{0, 0};
  fresh.bank = pulse_bank_[cfr_bank_];
  if (!take) {
    events_.underflow = true;
    count_event(&underflow_count_, true);
  }

  HldSample stage1_in = input_reg_;
  input_reg_ = fresh;
  HldSample stage2_in = stage_[0].push(stage1_in);
  HldSample hb_in = stage_[1].push(stage2_in);
  HldBeat dpd_in = halfband_.push(hb_in);

  for (int s = 0; s < 2; s++) {
    uint8_t* line = event_line_[s];
    const uint8_t due = line[kEventDelay - 1];
    for (int k = kEventDelay - 1; k > 0; k--) line[k] = line[k - 1];
    line[0] = uint8_t((stage_[s].pulse_event() ? 1 : 0) | (stage_[s].clip_event() ? 2 : 0));
    events_.pulse[s] = (due & 1) != 0;
    events_.clip[s] = (due & 2) != 0;
    count_event(&pulse_count_[s], events_.pulse[s]);
    count_event(&clip_count_[s], events_.clip[s]);
    if (events_.clip[s]) events_.cfr_clip = true;
  }

  // Boundary rule and swap
  uint32_t period = boundary_period_ == 0 ? 1 : boundary_period_;
  bool boundary = boundary_count_ == boundary_offset_;
  boundary_count_ = (boundary_count_ == period - 1) ? 0 : boundary_count_ + 1;
  if (swap_armed_ && boundary) {
    dpd_sel_ ^= 1;
    dpd_bank_[dpd_sel_].valid = true;
    swap_armed_ = false;
    swap_index_ = (uint32_t)(advance_count_ - kHldDpdEntry);
    drain_ = kHldDpdDrain;
    events_.swap_done = true;
  } else if (drain_ > 0) {
    drain_--;
  }
  HldBeat dpd_out = actuator_.process(dpd_in, dpd_bank_[dpd_sel_]);

  tap_.adv = true;
  tap_.real = !dpd_in.empty;
  tap_.bank = dpd_sel_;
  tap_.index = (uint32_t)(advance_count_ - kHldDpdEntry);
  tap_.lane[0] = dpd_in.empty ? HldIq{0, 0} : dpd_in.lane[0];
  tap_.lane[1] = dpd_in.empty ? HldIq{0, 0} : dpd_in.lane[1];

  // Actuator and output register delay
  int slot = (int)(advance_count_ % (kHldOutSlice - kHldDpdEntry));
  HldBeat leaving = delay_[slot];
  delay_[slot] = dpd_out;
  if (!leaving.empty) out_slice_[out_count_++] = leaving;

  // Sample index and carrier switch
  advance_count_++;
  sample_index_++;
  if (commit_pending_ && sample_index_ == commit_switch_) {
    commit_pending_ = false;
    cfr_bank_ ^= 1;
    events_.cfr_switch = true;
  }
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
uint32_t HldTxPathModel::status() const {
  uint32_t value = 0;
  if (path_reset_) value |= 1u << 0;
  if (dpd_sel_) value |= 1u << 1;
  if (dpd_bank_[dpd_sel_].valid) value |= 1u << 2;
  if (swap_armed_) value |= 1u << 3;
  if (dpd_blocked()) value |= 1u << 4;
  if (cfr_bank_) value |= 1u << 5;
  if (!pulse_bank_[cfr_bank_]->null) value |= 1u << 6;
  if (commit_pending_) value |= 1u << 7;
  value |= (mode_req_ & 3) << 8;
  value |= (mode_ & 3) << 10;
  return value;
}

static bool is_carrier_reg(uint32_t offset, int* car, int* field) {
  for (int c = 0; c < kHldNumCarriers; c++) {
    uint32_t base = 0x050 + 0x10 * c;
    if (offset >= base && offset < base + 0xC) {
      *car = c;
      *field = (int)((offset - base) / 4);
      return true;
    }
  }
  return false;
}

static bool is_proto_reg(uint32_t offset, int* car, int* tap) {
  for (int c = 0; c < kHldNumCarriers; c++) {
    uint32_t base = 0x100 + 0x80 * c;
    if (offset >= base && offset < base + 4 * kHldProtoLen) {
      *car = c;
      *tap = (int)((offset - base) / 4);
      return true;
    }
  }
  return false;
}

bool HldTxPathModel::reg_read(uint32_t offset, uint32_t* data) const {
  offset &= 0xFFC;
  uint32_t value = 0;
  int car = 0, field = 0;

  switch (offset) {
    case 0x000: value = path_reset_ ? 1 : 0; break;
    case 0x004: value = status(); break;
    case 0x008: value = 0; break;
    case 0x00C: value = boundary_period_; break;
    case 0x010: value = boundary_offset_; break;
    case 0x014: value = sample_index_; break;
    case 0x018: value = swap_index_; break;
    case 0x01C: value = switch_index_; break;
    case 0x020: value = underflow_count_; break;
    case 0x024: value = pulse_count_[0]; break;
    case 0x028: value = clip_count_[0]; break;
    case 0x02C: value = pulse_count_[1]; break;
    case 0x030: value = clip_count_[1]; break;
    case 0x040: value = shadow_.thresh[0]; break;
    case 0x044: value = shadow_.thresh[1]; break;
    case 0x048: value = 0; break;
    case 0x240: value = lut_stage_; break;
    default:
      if (is_carrier_reg(offset, &car, &field)) {
        const HldCarrierShadow& c = shadow_.carrier[car];
        if (field == 0) value = c.enable ? 1 : 0;
        if (field == 1) value = (uint32_t)c.freq;
        if (field == 2) value = c.weight;
      } else if (is_proto_reg(offset, &car, &field)) {
        value = (uint32_t)shadow_.carrier[car].proto[field];
      } else if (offset >= 0x200 && offset < 0x220) {
        value = dpd_bank_[dpd_sel_ ^ 1].term_cfg[(offset - 0x200) / 4];
      } else {
        return false;
      }
  }
  if (data) *data = value;
  return true;
}

bool HldTxPathModel::reg_write(uint32_t offset, uint32_t data) {
  offset &= 0xFFC;
  int car = 0, field = 0;
  bool shadow_reg = offset == 0x040 || offset == 0x044 || is_carrier_reg(offset, &car, &field) ||
                    is_proto_reg(offset, &car, &field);
  bool dpd_reg = (offset >= 0x200 && offset < 0x220) || offset >= 0x800;

  switch (offset) {
    case 0x004:
    case 0x014:
    case 0x018:
    case 0x01C:
      return false;
    case 0x008:
      if ((data & 1) && (swap_armed_ || engine_owned_)) return false;
      break;
    case 0x048:
      if ((data & 1) && commit_pending_) return false;
      break;
    case 0x000:
    case 0x00C:
    case 0x010:
    case 0x020:
    case 0x024:
    case 0x028:
    case 0x02C:
    case 0x030:
    case 0x240:
      break;
    default:
      if (shadow_reg) {
        if (commit_pending_) return false;
      } else if (dpd_reg) {
        if (dpd_blocked() || engine_owned_) return false;
      } else {
        return false;
      }
  }

  pending_.push_back(PendingWrite{offset, data, sample_index_});
  return true;
}

void HldTxPathModel::apply_write(const PendingWrite& write) {
  uint32_t offset = write.offset;
  uint32_t data = write.data;
  int car = 0, field = 0;

  switch (offset) {
    case 0x000:
      path_reset_ = data & 1;
      // Clear at once so that the first clock of the reset already reads cleared state
      if (path_reset_) clear_path();
      return;
    case 0x008:
      if (data & 1) {
        if (swap_hold_)
          swap_held_ = true;
        else
          swap_armed_ = true;
      }
      return;
    case 0x00C:
      boundary_period_ = data & 0xFFFFFF;
      boundary_count_ = 0;
      return;
    case 0x010:
      boundary_offset_ = data & 0xFFFFFF;
      boundary_count_ = 0;
      return;
    case 0x020: underflow_count_ = events_.underflow ? 1 : 0; return;
    case 0x024: pulse_count_[0] = events_.pulse[0] ? 1 : 0; return;
    case 0x028: clip_count_[0] = events_.clip[0] ? 1 : 0; return;
    case 0x02C: pulse_count_[1] = events_.pulse[1] ? 1 : 0; return;
    case 0x030: clip_count_[1] = events_.clip[1] ? 1 : 0; return;
    case 0x040: shadow_.thresh[0] = data & 0x7FFF; return;
    case 0x044: shadow_.thresh[1] = data & 0x7FFF; return;
    case 0x048:
      if (data & 1) {
        commit_switch_ = write.index + kHldSwitchDelay;
        switch_index_ = commit_switch_;
        // A commit written in a path reset is cancelled at once, its bank null
        if (path_reset_) {
          pulse_bank_[cfr_bank_ ^ 1] = std::make_shared<const HldPulseBank>();
          return;
        }
        pulse_bank_[cfr_bank_ ^ 1] = std::make_shared<const HldPulseBank>(hld_build_pulse_bank(shadow_));
        commit_pending_ = true;
      }
      return;
    case 0x240: lut_stage_ = data & 0x3FFFF; return;
    default: break;
  }

  if (is_carrier_reg(offset, &car, &field)) {
    HldCarrierShadow& c = shadow_.carrier[car];
    if (field == 0) c.enable = data & 1;
    if (field == 1) c.freq = hld_sext(data, 16);
    if (field == 2) c.weight = data & 0xFFFF;
  } else if (is_proto_reg(offset, &car, &field)) {
    shadow_.carrier[car].proto[field] = hld_sext(data, 16);
  } else if (offset >= 0x200 && offset < 0x220) {
    dpd_bank_[dpd_sel_ ^ 1].term_cfg[(offset - 0x200) / 4] = data & 0x1F;
  } else if (offset >= 0x800) {
    int term = (int)((offset - 0x800) / 256);
    int entry = (int)((offset - 0x800) % 256) / 4;
    HldDpdBank& bank = dpd_bank_[dpd_sel_ ^ 1];
    bank.lut_i[term][entry] = hld_sext(lut_stage_, 18);
    bank.lut_q[term][entry] = hld_sext(data, 18);
  }
}

// ----------------------------------------------------------------------------
// Engine hooks
// ----------------------------------------------------------------------------
bool HldTxPathModel::engine_load_term(int term, uint32_t cfg) {
  if (dpd_blocked() || term < 0 || term >= kHldDpdTerms) return false;
  dpd_bank_[dpd_sel_ ^ 1].term_cfg[term] = cfg & 0x1F;
  return true;
}

bool HldTxPathModel::engine_load_lut(int term, int entry, int32_t re, int32_t im) {
  if (dpd_blocked() || term < 0 || term >= kHldDpdTerms || entry < 0 || entry >= kHldLutDepth) return false;
  HldDpdBank& bank = dpd_bank_[dpd_sel_ ^ 1];
  bank.lut_i[term][entry] = hld_sat18(re);
  bank.lut_q[term][entry] = hld_sat18(im);
  return true;
}

bool HldTxPathModel::engine_arm_swap() {
  if (swap_armed_) return false;
  swap_armed_ = true;
  return true;
}

void HldTxPathModel::set_swap_hold(bool hold) {
  swap_hold_ = hold;
  if (!hold && swap_held_) {
    swap_held_ = false;
    swap_armed_ = true;
  }
}

void HldTxPathModel::set_mode_status(uint32_t requested, uint32_t effective) {
  mode_req_ = requested & 3;
  mode_ = effective & 3;
}
