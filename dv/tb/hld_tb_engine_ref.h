// ============================================================================
// hld_tb_engine_ref.h : engine references of the testbench
// ============================================================================

#ifndef HLD_TB_ENGINE_REF_H
#define HLD_TB_ENGINE_REF_H

#include <cstdint>
#include <memory>

#include "hld_tb_types.h"

// ----------------------------------------------------------------------------
// Register file of an idle engine
// ----------------------------------------------------------------------------
// Written from the specification alone. It covers the engine registers, the
// slot counter and the observation port while every path is OFF, and
// withdraws at the first MODE write other than OFF.
class HldEngineRegsRef : public HldEngineRef {
 public:
  HldEngineRegsRef() { rst(); }
  const char* name() const override { return "engine registers"; }
  void rst() override;
  bool obs_tready() const override { return !engine_reset_; }
  uint32_t obs_path_sel() const override { return 0; }
  bool reg_write(uint32_t addr, uint32_t data) override;
  HldEngineRead reg_read(uint32_t addr) const override;
  void set_engine_reset(bool held) override { engine_reset_ = held; }
  uint32_t irq_events() const override { return 0; }
  void clock(const HldObsPortsIn& in) override;
  bool exact() const override { return exact_; }
  uint32_t ignored_bits(uint32_t addr) const override;

 private:
  static constexpr int kPaths = 4;
  static constexpr int kBasis = 32;

  bool exact_ = true;
  bool engine_reset_ = false;

  // slot counter, a slot of at least 8 clocks whatever ENG_SLOT_LEN holds
  static constexpr uint32_t kSlotLenMin = 8;
  uint32_t slot_len_ = 180000;
  // ENG_SLOT_LEN before the writes of this clock, which a slot takes in its clock 0
  uint32_t slot_len_taken_ = 180000;
  uint32_t slot_len_active_ = 180000;
  int64_t slot_position_ = -1;
  uint32_t slot_ = 0;
  uint32_t slot_history_[4] = {};

  // configuration
  uint32_t settle_ = 256, obs_offset_ = 64, num_basis_ = 0, mu_ = 0x8000, lambda_ = 0, fault_limit_ = 4;
  uint32_t nmse_margin_ = 0x300, nmse_ceiling_ = 0xF600, obs_power_min_ = 0x100, sat_limit_ = 8;
  uint32_t corr_min_ = 0x4000, tx_power_min_ = 0x40;
  uint32_t basis_[kBasis] = {};
  uint32_t term_cfg_[8] = {};
  uint32_t mode_[kPaths] = {}, period_[kPaths] = {}, deadline_[kPaths] = {}, phase_[kPaths] = {};
  uint32_t gain_ref_[kPaths] = {};
  uint32_t store_[kPaths][kBasis][2] = {};
  bool store_known_[kPaths][kBasis][2] = {};
};

// Fixed-point engine model, or null when it is not built into the testbench
std::unique_ptr<HldEngineRef> hld_make_engine_model(HldPathRef* const paths[4]);
bool hld_engine_model_built();

#endif
