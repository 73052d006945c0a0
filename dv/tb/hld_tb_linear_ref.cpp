// ============================================================================
// hld_tb_linear_ref.cpp : path reference with crest reduction idle
// ============================================================================

#include "hld_tb_linear_ref.h"

#include <algorithm>
#include <cstring>

namespace {

const int64_t kHalfbandTaps[6] = {82377, -24393, 11479, -5541, 2387, -773};
const int kHistory = 512;

int64_t floor_shift(int64_t v, int n) {
  // arithmetic shift right with rounding towards minus infinity
  return v >= 0 ? (v >> n) : -(((-v) + ((int64_t(1) << n) - 1)) >> n);
}

int32_t sat16(int64_t v) { return int32_t(std::min<int64_t>(32767, std::max<int64_t>(-32768, v))); }

int32_t sign_extend(uint32_t v, int bits) {
  uint32_t m = 1u << (bits - 1);
  v &= (bits == 32) ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  return int32_t((v ^ m) - m);
}

uint32_t isqrt(uint64_t v) {
  uint64_t r = 0;
  while ((r + 1) * (r + 1) <= v) r++;
  return uint32_t(r);
}

}  // namespace

HldLinearPathRef::HldLinearPathRef() { rst(); }

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
void HldLinearPathRef::rst() {
  path_ctrl_ = 0;
  boundary_period_ = 1;
  boundary_offset_ = 0;
  for (int c = 0; c < 2; c++) {
    thresh_[c] = 0;
    car_ctrl_[c] = 0;
    car_freq_[c] = 0;
    car_weight_[c] = 0;
    for (int k = 0; k < 25; k++) proto_[c][k] = 0;
  }
  lut_stage_ = 0;

  std::memset(banks_, 0, sizeof(banks_));
  dpd_bank_ = 0;
  swap_armed_ = false;
  swap_index_ = 0;

  cfr_null_[0] = cfr_null_[1] = true;
  std::memset(cfr_thresh_, 0, sizeof(cfr_thresh_));
  cfr_bank_ = 0;
  switch_index_ = 0;

  pending_.valid = false;
  exact_ = true;
  commit_pending_ = false;
  path_reset();
}

void HldLinearPathRef::path_reset() {
  in_slice_.clear();
  out_slice_.clear();
  hist_x_.assign(kHistory, HldIq{0, 0});
  hist_real_.assign(kHistory, 0);
  beat_bank_.assign(kHistory, -1);
  advances_ = 0;
  boundary_count_ = 0;
  drain_ = 0;
  underflow_count_ = 0;

  if (commit_pending_) cfr_null_[cfr_bank_ ^ 1] = true;
  commit_pending_ = false;
}

// ----------------------------------------------------------------------------
// Ports
// ----------------------------------------------------------------------------
HldPathPortsOut HldLinearPathRef::outputs() const {
  HldPathPortsOut out{};
  if (path_ctrl_ & 1) return out;
  out.tx_tready = in_slice_.size() < 2;
  out.dac_tvalid = !out_slice_.empty();
  if (out.dac_tvalid) {
    out.dac0 = out_slice_.front().s0;
    out.dac1 = out_slice_.front().s1;
  }
  return out;
}

HldIq HldLinearPathRef::taken(int64_t k) const {
  if (k < 0 || uint64_t(k) >= advances_) return HldIq{0, 0};
  return hist_x_[k % kHistory];
}

bool HldLinearPathRef::taken_real(int64_t k) const {
  if (k < 0 || uint64_t(k) >= advances_) return false;
  return hist_real_[k % kHistory] != 0;
}

// DAC-rate sequence u(n) at the actuator input
HldIq HldLinearPathRef::lane(int64_t n) const {
  if (n < 0) return HldIq{0, 0};
  int64_t s = n >> 1;
  if (!taken_real(s)) return HldIq{0, 0};
  if ((n & 1) == 0) return taken(s);

  int64_t acc_i = 0, acc_q = 0;
  for (int j = 0; j < 6; j++) {
    HldIq a = taken(s - j);
    HldIq b = taken(s + 1 + j);
    acc_i += kHalfbandTaps[j] * (int64_t(a.i) + b.i);
    acc_q += kHalfbandTaps[j] * (int64_t(a.q) + b.q);
  }
  return HldIq{sat16(floor_shift(acc_i + 65536, 17)), sat16(floor_shift(acc_q + 65536, 17))};
}

HldLinearPathRef::Beat HldLinearPathRef::actuator(int64_t s) const {
  int bank = beat_bank_[s % kHistory];
  if (bank < 0) return Beat{lane(2 * s), lane(2 * s + 1)};

  const DpdBank& b = banks_[bank];
  HldIq v[2];
  for (int k = 0; k < 2; k++) {
    int64_t n = 2 * s + k;
    int64_t acc_i = 0, acc_q = 0;
    for (int t = 0; t < 8; t++) {
      uint32_t cfg = b.term_cfg[t];
      if (!(cfg & 1)) continue;
      int m = (cfg >> 1) & 3;
      int l = (cfg >> 3) & 3;
      HldIq u = lane(n - m);
      HldIq e = lane(n - l);
      uint64_t power = uint64_t(int64_t(e.i) * e.i + int64_t(e.q) * e.q);
      uint32_t idx = std::min<uint32_t>(63, isqrt(power >> 18));
      HldIq c = b.lut[t][idx];
      acc_i += int64_t(u.i) * c.i - int64_t(u.q) * c.q;
      acc_q += int64_t(u.i) * c.q + int64_t(u.q) * c.i;
    }
    v[k] = HldIq{sat16(floor_shift(acc_i + 32768, 16)), sat16(floor_shift(acc_q + 32768, 16))};
  }
  return Beat{v[0], v[1]};
}

void HldLinearPathRef::clock(const HldPathPortsIn& in) {
  uint32_t index_at_start = uint32_t(advances_);
  bool underflow_event = false;

  if (path_ctrl_ & 1) {
    path_reset();
  } else {
    bool accept = in.tx_tvalid && in_slice_.size() < 2;
    bool pop = !out_slice_.empty() && in.dac_tready;
    bool adv = out_slice_.size() < 2;
    bool push = false;
    Beat beat{};

    if (adv) {
      int64_t k = int64_t(advances_);
      HldIq x{0, 0};
      bool real = !in_slice_.empty();
      if (real) {
        x = in_slice_.front();
        in_slice_.pop_front();
      } else {
        underflow_event = true;
      }
      hist_x_[k % kHistory] = x;
      hist_real_[k % kHistory] = real;
      advances_++;

      // bank select at the actuator input
      uint32_t period = boundary_period_ ? boundary_period_ : 1;
      bool boundary = boundary_count_ == boundary_offset_;
      boundary_count_ = (boundary_count_ == period - 1) ? 0 : boundary_count_ + 1;
      int64_t s_act = k - 103;
      if (boundary && swap_armed_) {
        dpd_bank_ ^= 1;
        banks_[dpd_bank_].valid = true;
        swap_armed_ = false;
        swap_index_ = uint32_t(s_act);
        drain_ = 16;
      } else if (drain_ > 0) {
        drain_--;
      }
      if (s_act >= 0) beat_bank_[s_act % kHistory] = banks_[dpd_bank_].valid ? int8_t(dpd_bank_) : int8_t(-1);

      // output register
      int64_t s_out = k - 120;
      if (s_out >= 0 && taken_real(s_out)) {
        beat = actuator(s_out);
        push = true;
      }

      // carrier switch
      if (commit_pending_ && uint32_t(advances_) == switch_index_) {
        cfr_bank_ ^= 1;
        commit_pending_ = false;
        if (!cfr_null_[cfr_bank_] && (cfr_thresh_[cfr_bank_][0] || cfr_thresh_[cfr_bank_][1])) exact_ = false;
      }
    }

    if (pop) out_slice_.pop_front();
    if (push) out_slice_.push_back(beat);
    if (accept) in_slice_.push_back(HldIq{sign_extend(uint32_t(in.tx_tdata.i), 16), sign_extend(uint32_t(in.tx_tdata.q), 16)});
    if (underflow_event && underflow_count_ != 0xFFFFFFFFu) underflow_count_++;
  }

  if (pending_.valid) {
    uint32_t offset = pending_.offset;
    pending_.valid = false;
    if (offset == 0x020) underflow_count_ = underflow_event ? 1 : 0;
    if (offset == 0x048) {
      switch_index_ = index_at_start + 512;
      commit_pending_ = true;
      cfr_null_[cfr_bank_ ^ 1] = bank_null_from_shadow();
      cfr_thresh_[cfr_bank_ ^ 1][0] = thresh_[0];
      cfr_thresh_[cfr_bank_ ^ 1][1] = thresh_[1];
    } else {
      apply_write(offset, pending_.data);
    }
  }
}

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
bool HldLinearPathRef::bank_null_from_shadow() const {
  int64_t d = 0;
  bool any = false;
  for (int c = 0; c < 2; c++) {
    if (!(car_ctrl_[c] & 1)) continue;
    any = true;
    d += int64_t(car_weight_[c]) * sign_extend(proto_[c][0], 16);
  }
  return !any || d <= 0;
}

static bool is_shadow(uint32_t offset) {
  if (offset == 0x040 || offset == 0x044) return true;
  for (uint32_t c = 0; c < 2; c++) {
    if (offset == 0x050 + 16 * c || offset == 0x054 + 16 * c || offset == 0x058 + 16 * c) return true;
    if (offset >= 0x100 + 128 * c && offset < 0x100 + 128 * c + 100) return true;
  }
  return false;
}

bool HldLinearPathRef::reg_read(uint32_t offset, uint32_t* data) const {
  offset &= 0xFFC;
  uint32_t v = 0;
  switch (offset) {
    case 0x000: v = path_ctrl_; break;
    case 0x004:
      v = (path_ctrl_ & 1) | (dpd_bank_ << 1) | (uint32_t(banks_[dpd_bank_].valid) << 2) | (uint32_t(swap_armed_) << 3) |
          (uint32_t(swap_armed_ || drain_ > 0) << 4) | (cfr_bank_ << 5) | (uint32_t(!cfr_null_[cfr_bank_]) << 6) |
          (uint32_t(commit_pending_) << 7);
      break;
    case 0x008: v = 0; break;
    case 0x00C: v = boundary_period_; break;
    case 0x010: v = boundary_offset_; break;
    case 0x014: v = uint32_t(advances_); break;
    case 0x018: v = swap_index_; break;
    case 0x01C: v = switch_index_; break;
    case 0x020: v = underflow_count_; break;
    case 0x024:
    case 0x028:
    case 0x02C:
    case 0x030: v = 0; break;
    case 0x040: v = thresh_[0]; break;
    case 0x044: v = thresh_[1]; break;
    case 0x048: v = 0; break;
    case 0x240: v = lut_stage_; break;
    default: {
      bool found = false;
      for (uint32_t c = 0; c < 2 && !found; c++) {
        if (offset == 0x050 + 16 * c) v = car_ctrl_[c], found = true;
        if (offset == 0x054 + 16 * c) v = uint32_t(sign_extend(car_freq_[c], 16)), found = true;
        if (offset == 0x058 + 16 * c) v = car_weight_[c], found = true;
        if (offset >= 0x100 + 128 * c && offset < 0x100 + 128 * c + 100)
          v = uint32_t(sign_extend(proto_[c][(offset - 0x100 - 128 * c) / 4], 16)), found = true;
      }
      if (offset >= 0x200 && offset < 0x220) v = banks_[dpd_bank_ ^ 1].term_cfg[(offset - 0x200) / 4], found = true;
      if (!found) return false;
    }
  }
  *data = v;
  return true;
}

bool HldLinearPathRef::refused(uint32_t offset, uint32_t data) const {
  bool blocked = swap_armed_ || drain_ > 0;
  switch (offset) {
    case 0x004:
    case 0x014:
    case 0x018:
    case 0x01C: return true;
    case 0x008: return (data & 1) && swap_armed_;
    case 0x048: return (data & 1) && commit_pending_;
    case 0x000:
    case 0x00C:
    case 0x010:
    case 0x020:
    case 0x024:
    case 0x028:
    case 0x02C:
    case 0x030:
    case 0x240: return false;
    default: break;
  }
  if (is_shadow(offset)) return commit_pending_;
  if (offset >= 0x200 && offset < 0x220) return blocked;
  if (offset >= 0x800 && offset < 0x1000) return blocked;
  return true;
}

bool HldLinearPathRef::reg_write(uint32_t offset, uint32_t data) {
  offset &= 0xFFC;
  if (refused(offset, data)) return false;
  if (offset == 0x048 && !(data & 1)) return true;
  pending_ = PendingWrite{true, offset, data};
  return true;
}

void HldLinearPathRef::apply_write(uint32_t offset, uint32_t data) {
  switch (offset) {
    case 0x000: path_ctrl_ = data & 1; return;
    case 0x008:
      if (data & 1) swap_armed_ = true;
      return;
    case 0x00C:
      boundary_period_ = data & 0xFFFFFF;
      boundary_count_ = 0;
      return;
    case 0x010:
      boundary_offset_ = data & 0xFFFFFF;
      boundary_count_ = 0;
      return;
    case 0x040: thresh_[0] = data & 0x7FFF; return;
    case 0x044: thresh_[1] = data & 0x7FFF; return;
    case 0x240: lut_stage_ = data & 0x3FFFF; return;
    default: break;
  }
  for (uint32_t c = 0; c < 2; c++) {
    if (offset == 0x050 + 16 * c) car_ctrl_[c] = data & 1;
    if (offset == 0x054 + 16 * c) car_freq_[c] = data & 0xFFFF;
    if (offset == 0x058 + 16 * c) car_weight_[c] = data & 0xFFFF;
    if (offset >= 0x100 + 128 * c && offset < 0x100 + 128 * c + 100) proto_[c][(offset - 0x100 - 128 * c) / 4] = data & 0xFFFF;
  }
  if (offset >= 0x200 && offset < 0x220) banks_[dpd_bank_ ^ 1].term_cfg[(offset - 0x200) / 4] = data & 0x1F;
  if (offset >= 0x800 && offset < 0x1000) {
    uint32_t t = (offset - 0x800) / 256;
    uint32_t i = ((offset - 0x800) % 256) / 4;
    banks_[dpd_bank_ ^ 1].lut[t][i] = HldIq{sign_extend(lut_stage_, 18), sign_extend(data, 18)};
  }
}
