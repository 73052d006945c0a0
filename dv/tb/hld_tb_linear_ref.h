// ============================================================================
// hld_tb_linear_ref.h : path reference with crest reduction idle
// ============================================================================

#ifndef HLD_TB_LINEAR_REF_H
#define HLD_TB_LINEAR_REF_H

#include <cstdint>
#include <deque>
#include <vector>

#include "hld_tb_types.h"

// Written from the interface specification alone. It covers the flow
// control, the half-band interpolator, the predistortion actuator and every
// path register, but not peak cancellation. It drops out of exact mode when
// a pulse bank with a non-zero threshold is switched in.
class HldLinearPathRef : public HldPathRef {
 public:
  HldLinearPathRef();
  const char* name() const override { return "linear"; }
  void rst() override;
  HldPathPortsOut outputs() const override;
  bool reg_write(uint32_t offset, uint32_t data) override;
  bool reg_read(uint32_t offset, uint32_t* data) const override;
  void clock(const HldPathPortsIn& in) override;
  bool exact() const override { return exact_; }

 private:
  struct Beat {
    HldIq s0;
    HldIq s1;
  };
  struct DpdBank {
    uint32_t term_cfg[8];
    HldIq lut[8][64];
    bool valid;
  };
  struct PendingWrite {
    bool valid;
    uint32_t offset;
    uint32_t data;
  };

  void path_reset();
  bool refused(uint32_t offset, uint32_t data) const;
  void apply_write(uint32_t offset, uint32_t data);
  HldIq taken(int64_t k) const;
  bool taken_real(int64_t k) const;
  HldIq lane(int64_t n) const;
  Beat actuator(int64_t s) const;
  bool bank_null_from_shadow() const;

  // configuration
  uint32_t path_ctrl_;
  uint32_t boundary_period_;
  uint32_t boundary_offset_;
  uint32_t thresh_[2];
  uint32_t car_ctrl_[2];
  uint32_t car_freq_[2];
  uint32_t car_weight_[2];
  uint32_t proto_[2][25];
  uint32_t lut_stage_;

  // predistortion banks
  DpdBank banks_[2];
  uint32_t dpd_bank_;
  bool swap_armed_;
  uint32_t drain_;
  uint32_t swap_index_;
  std::vector<int8_t> beat_bank_;

  // pulse banks
  bool cfr_null_[2];
  uint32_t cfr_thresh_[2][2];
  uint32_t cfr_bank_;
  bool commit_pending_;
  uint32_t switch_index_;

  // flow and pipeline
  std::deque<HldIq> in_slice_;
  std::deque<Beat> out_slice_;
  std::vector<HldIq> hist_x_;
  std::vector<uint8_t> hist_real_;
  uint64_t advances_;
  uint32_t boundary_count_;

  // counters
  uint32_t underflow_count_;

  PendingWrite pending_;
  bool exact_;
};

#endif
