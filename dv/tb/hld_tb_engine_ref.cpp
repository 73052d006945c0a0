// ============================================================================
// hld_tb_engine_ref.cpp : engine references of the testbench
// ============================================================================

#include "hld_tb_engine_ref.h"

#include "hld_dfe_regs.h"

#if HLD_TB_HAVE_ENGINE
#include "hld_engine_model.h"
#endif

namespace {

uint32_t sign_extend(uint32_t value, int bits) { return uint32_t(int32_t(value << (32 - bits)) >> (32 - bits)); }

// signed fields read back sign-extended
HldEngineRead signed_field(uint32_t value, int bits) {
  HldEngineRead r;
  r.ok = true;
  r.data = sign_extend(value, bits);
  return r;
}

HldEngineRead plain(uint32_t value) {
  HldEngineRead r;
  r.ok = true;
  r.data = value;
  return r;
}

}  // namespace

// ============================================================================
// Register file of an idle engine
// ============================================================================
void HldEngineRegsRef::rst() {
  engine_reset_ = false;
  slot_len_ = slot_len_taken_ = slot_len_active_ = 180000;
  slot_position_ = -1;
  slot_ = 0;
  for (auto& h : slot_history_) h = 0;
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
  for (auto& b : basis_) b = 0;
  for (auto& t : term_cfg_) t = 0;
  for (int p = 0; p < kPaths; p++) {
    mode_[p] = 0;
    period_[p] = 4;
    deadline_[p] = 4;
    phase_[p] = uint32_t(p);
    gain_ref_[p] = 0x8000;
    for (int j = 0; j < kBasis; j++)
      for (int k = 0; k < 2; k++) store_known_[p][j][k] = false;
  }
}

void HldEngineRegsRef::clock(const HldObsPortsIn&) {
  // a slot lasts ENG_SLOT_LEN clocks, but at least 64
  constexpr uint32_t kSlotLenMin = 64;
  auto length = [](uint32_t value) { return value < kSlotLenMin ? kSlotLenMin : value; };

  for (int k = 3; k > 0; k--) slot_history_[k] = slot_history_[k - 1];
  slot_history_[0] = slot_;
  if (engine_reset_) {
    slot_position_ = -1;
    slot_ = 0;
    slot_len_taken_ = slot_len_;
    slot_len_active_ = length(slot_len_);
    return;
  }
  slot_position_++;
  if (slot_position_ >= int64_t(slot_len_active_)) {
    slot_position_ = 0;
    slot_++;
    slot_len_active_ = length(slot_len_taken_);
  }
  slot_len_taken_ = slot_len_;
}

bool HldEngineRegsRef::reg_write(uint32_t addr, uint32_t data) {
  for (int p = 0; p < kPaths; p++) {
    uint32_t base = HLD_ENG_PATH_BASE(p);
    if (addr >= base && addr < base + 0x40) {
      switch (addr - base) {
        case 0x00:
          mode_[p] = data & 3;
          if (mode_[p] != HLD_MODE_OFF) exact_ = false;
          return true;
        case 0x04: period_[p] = data & 0xFF; return true;
        case 0x08: deadline_[p] = data & 0xFF; return true;
        case 0x0C: phase_[p] = data & 0xFF; return true;
        case 0x14: case 0x18: case 0x30: return true;
        case 0x28: return true;
        case 0x2C: gain_ref_[p] = data & 0xFFFF; return true;
        default: return false;
      }
    }
    if (addr >= HLD_COEF_STORE(p, 0) && addr < HLD_COEF_STORE(p, 0) + 0x100) {
      uint32_t j = (addr - HLD_COEF_STORE(p, 0)) >> 3, part = (addr >> 2) & 1;
      store_[p][j][part] = data & 0xFFFFFF;
      store_known_[p][j][part] = true;
      return true;
    }
  }
  if (addr >= HLD_ENG_BASIS(0) && addr <= HLD_ENG_BASIS(31)) {
    basis_[(addr - HLD_ENG_BASIS(0)) >> 2] = data & 0x3F;
    return true;
  }
  if (addr >= HLD_ENG_TERM_CFG(0) && addr <= HLD_ENG_TERM_CFG(7)) {
    term_cfg_[(addr - HLD_ENG_TERM_CFG(0)) >> 2] = data & 0x1E;
    return true;
  }
  switch (addr) {
    case HLD_ENG_SLOT_LEN: slot_len_ = data & 0xFFFFF; return true;
    case HLD_ENG_SETTLE: settle_ = data & 0xFFF; return true;
    case HLD_ENG_OBS_OFFSET: obs_offset_ = data & 0xFFF; return true;
    case HLD_ENG_NUM_BASIS: num_basis_ = data & 0x3F; return true;
    case HLD_ENG_MU: mu_ = data & 0xFFFF; return true;
    case HLD_ENG_LAMBDA: lambda_ = data & 0xFFFF; return true;
    case HLD_ENG_FAULT_LIMIT: fault_limit_ = data & 0xFF; return true;
    case HLD_ENG_NMSE_MARGIN: nmse_margin_ = data & 0xFFFF; return true;
    case HLD_ENG_NMSE_CEILING: nmse_ceiling_ = data & 0xFFFF; return true;
    case HLD_ENG_OBS_POWER_MIN: obs_power_min_ = data & 0xFFFF; return true;
    case HLD_ENG_SAT_LIMIT: sat_limit_ = data & 0x3FF; return true;
    case HLD_ENG_CORR_MIN: corr_min_ = data & 0xFFFF; return true;
    case HLD_ENG_TX_POWER_MIN: tx_power_min_ = data & 0xFFFF; return true;
    default: return false;
  }
}

HldEngineRead HldEngineRegsRef::reg_read(uint32_t addr) const {
  HldEngineRead none;
  for (int p = 0; p < kPaths; p++) {
    uint32_t base = HLD_ENG_PATH_BASE(p);
    if (addr >= base && addr < base + 0x40) {
      switch (addr - base) {
        case 0x00: return plain(mode_[p]);
        case 0x04: return plain(period_[p]);
        case 0x08: return plain(deadline_[p]);
        case 0x0C: return plain(phase_[p]);
        case 0x10: return plain(0);
        case 0x14: case 0x18: case 0x30: return plain(0);
        case 0x1C: return signed_field(0x7F, 8);
        case 0x20: return signed_field(0, 16);
        case 0x24: return plain(0);
        case 0x28: return plain(0);
        case 0x2C: return plain(gain_ref_[p]);
        case 0x34: return plain(0);
        default: return none;
      }
    }
    if (addr >= HLD_COEF_STORE(p, 0) && addr < HLD_COEF_STORE(p, 0) + 0x100) {
      uint32_t j = (addr - HLD_COEF_STORE(p, 0)) >> 3, part = (addr >> 2) & 1;
      if (!store_known_[p][j][part]) {
        HldEngineRead r;
        r.ok = r.any = true;
        return r;
      }
      return signed_field(store_[p][j][part], 24);
    }
  }
  if (addr >= HLD_ENG_TERM_CFG(0) && addr <= HLD_ENG_TERM_CFG(7)) return plain(term_cfg_[(addr - HLD_ENG_TERM_CFG(0)) >> 2]);
  if (addr >= HLD_ENG_BASIS(0) && addr <= HLD_ENG_BASIS(31)) return plain(basis_[(addr - HLD_ENG_BASIS(0)) >> 2]);

  // windows hold no defined content before the first capture
  bool ne = addr >= HLD_NE_WINDOW(0) && addr < HLD_NE_WINDOW(HLD_NE_ENTRIES) && (addr & 0xC) != 0xC;
  bool solve = addr >= HLD_SOLVE_WINDOW(0) && addr <= HLD_SOLVE_WINDOW(31) + 4;
  bool good = addr >= HLD_GOOD_WINDOW(0, 0) && addr <= HLD_GOOD_WINDOW(3, 31) + 4 && ((addr & 0xFF) < 0x100);
  if (ne || solve || good) {
    HldEngineRead r;
    r.ok = r.any = true;
    return r;
  }

  switch (addr) {
    case HLD_ENG_SLOT_LEN: return plain(slot_len_);
    case HLD_ENG_SETTLE: return plain(settle_);
    case HLD_ENG_OBS_OFFSET: return plain(obs_offset_);
    case HLD_ENG_NUM_BASIS: return plain(num_basis_);
    case HLD_ENG_MU: return plain(mu_);
    case HLD_ENG_LAMBDA: return plain(lambda_);
    case HLD_ENG_FAULT_LIMIT: return plain(fault_limit_);
    case HLD_ENG_NMSE_MARGIN: return plain(nmse_margin_);
    case HLD_ENG_NMSE_CEILING: return signed_field(nmse_ceiling_, 16);
    case HLD_ENG_OBS_POWER_MIN: return plain(obs_power_min_);
    case HLD_ENG_SAT_LIMIT: return plain(sat_limit_);
    case HLD_ENG_CORR_MIN: return plain(corr_min_);
    case HLD_ENG_TX_POWER_MIN: return plain(tx_power_min_);
    case HLD_ENG_STATUS: return plain(0);
    case HLD_ENG_SLOT_INDEX: {
      // status may lag the slot by up to three clocks
      HldEngineRead r = plain(slot_);
      r.have_alternative = slot_history_[3] != slot_;
      r.alternative = slot_history_[3];
      return r;
    }
    default: return none;
  }
}

// busy bits of ENG_STATUS, for diagnosis only
uint32_t HldEngineRegsRef::ignored_bits(uint32_t addr) const {
  return addr == HLD_ENG_STATUS ? (1u << 2) | (1u << 5) : 0;
}

// ============================================================================
// Fixed-point engine model
// ============================================================================
#if HLD_TB_HAVE_ENGINE && HLD_TB_HAVE_MODEL
namespace {

class HldEngineModelRef : public HldEngineRef {
 public:
  explicit HldEngineModelRef(HldTxPathModel* paths[4]) : model_(paths) {}
  const char* name() const override { return "engine model"; }
  void rst() override { model_.rst(); }
  bool obs_tready() const override { return model_.obs_tready(); }
  uint32_t obs_path_sel() const override { return model_.obs_path_sel(); }
  bool reg_write(uint32_t addr, uint32_t data) override { return model_.reg_write(addr, data); }
  HldEngineRead reg_read(uint32_t addr) const override {
    HldEngineRead r;
    r.ok = model_.reg_read(addr, &r.data);
    if (r.ok && !window_defined(addr)) r.any = true;
    if (r.ok && !r.any) r.have_old = model_.good_word_before(addr, &r.old);
    return r;
  }
  void set_engine_reset(bool held) override { model_.set_engine_reset(held); }
  uint32_t irq_events() const override { return model_.irq_events(); }
  void clock(const HldObsPortsIn& in) override { model_.clock(in.tvalid, in.s0, in.s1); }
  uint32_t ignored_bits(uint32_t addr) const override {
    return addr == HLD_ENG_STATUS ? HldEngineModel::kStatusBusyMask : 0;
  }
  int64_t clock_in_slot() const override { return model_.clock_in_slot(); }
  bool capture_end(int64_t* slot, int64_t* clock) const override {
    *slot = model_.capture_end_slot();
    *clock = model_.capture_end_clock();
    return *slot >= 0;
  }
  void set_solve_end_clocks(int64_t load_first, int64_t load_last, int64_t fault_first, int64_t fault_last,
                            int64_t solve) override {
    HldEngineModel::SolveEndClocks clocks;
    clocks.load_first = load_first;
    clocks.load_last = load_last;
    clocks.fault_first = fault_first;
    clocks.fault_last = fault_last;
    clocks.solve = solve;
    model_.set_solve_end_clocks(clocks);
  }
  std::string reference_error() const override { return model_.model_error(); }

 private:
  // window content is not defined before the job that writes it
  bool window_defined(uint32_t addr) const {
    bool ne = addr >= HLD_NE_WINDOW(0) && addr < HLD_SOLVE_WINDOW(0);
    bool solve = addr >= HLD_SOLVE_WINDOW(0) && addr < HLD_GOOD_WINDOW(0, 0);
    // the last good window reads 0 until the first starting-vector load after rst_n
    if (!ne && !solve) return true;
    for (const auto& job : model_.jobs()) {
      if (ne && job.captured) return true;
      if (solve && (job.solved || job.converted)) return true;
    }
    return false;
  }

  HldEngineModel model_;
};

}  // namespace

std::unique_ptr<HldEngineRef> hld_make_engine_model(HldPathRef* const paths[4]) {
  HldTxPathModel* models[4];
  for (int p = 0; p < 4; p++) {
    auto* ref = dynamic_cast<HldModelRef*>(paths[p]);
    if (!ref) return nullptr;
    models[p] = ref->path_model();
  }
  return std::unique_ptr<HldEngineRef>(new HldEngineModelRef(models));
}

bool hld_engine_model_built() { return true; }
#else
std::unique_ptr<HldEngineRef> hld_make_engine_model(HldPathRef* const[4]) { return nullptr; }
bool hld_engine_model_built() { return false; }
#endif
