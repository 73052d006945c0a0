// ============================================================================
// hld_tb_types.h : testbench port types and reference interface
// ============================================================================

#ifndef HLD_TB_TYPES_H
#define HLD_TB_TYPES_H

#include <cstdint>
#include <string>

// The transaction-level model provides the port structs. Without it the
// testbench declares the same structs so the linear-path reference still
// builds, and every test that needs the model fails.
#if __has_include("hld_tx_model.h")
#include "hld_tx_model.h"
#define HLD_TB_HAVE_MODEL 1
#else
#define HLD_TB_HAVE_MODEL 0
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
#endif

// ----------------------------------------------------------------------------
// Path reference interface
// ----------------------------------------------------------------------------
class HldPathRef {
 public:
  virtual ~HldPathRef() {}
  virtual const char* name() const = 0;
  virtual void rst() = 0;
  virtual HldPathPortsOut outputs() const = 0;
  virtual bool reg_write(uint32_t offset, uint32_t data) = 0;
  virtual bool reg_read(uint32_t offset, uint32_t* data) const = 0;
  virtual void clock(const HldPathPortsIn& in) = 0;

  // false once the reference meets a case it cannot predict
  virtual bool exact() const { return true; }
};

#if HLD_TB_HAVE_MODEL
class HldModelRef : public HldPathRef {
 public:
  const char* name() const override { return "model"; }
  void rst() override { model.rst(); }
  HldPathPortsOut outputs() const override { return model.outputs(); }
  bool reg_write(uint32_t offset, uint32_t data) override { return model.reg_write(offset, data); }
  bool reg_read(uint32_t offset, uint32_t* data) const override { return model.reg_read(offset, data); }
  void clock(const HldPathPortsIn& in) override { model.clock(in); }
  HldTxPathModel* path_model() { return &model; }

 private:
  HldTxPathModel model;
};
#endif

// ----------------------------------------------------------------------------
// Engine reference interface
// ----------------------------------------------------------------------------
struct HldObsPortsIn {
  bool tvalid;
  HldIq s0;
  HldIq s1;
};

struct HldEngineRead {
  bool ok = false;
  uint32_t data = 0;
  // a second value the design may return where the specification allows two
  bool have_alternative = false;
  uint32_t alternative = 0;
  // the content is not defined yet, any data with OKAY is accepted
  bool any = false;
  // signed window word that may still hold its value from before an update in progress
  bool have_old = false;
  uint32_t old = 0;
};

class HldEngineRef {
 public:
  virtual ~HldEngineRef() {}
  virtual const char* name() const = 0;
  virtual void rst() = 0;
  virtual bool obs_tready() const = 0;
  virtual uint32_t obs_path_sel() const = 0;

  // engine registers and windows, 0x0100 - 0x0FFF and 0x8000 - 0xBFFF
  virtual bool reg_write(uint32_t addr, uint32_t data) = 0;
  virtual HldEngineRead reg_read(uint32_t addr) const = 0;

  // CTRL.ENGINE_RESET as the register holds it from the next clock
  virtual void set_engine_reset(bool held) = 0;

  // JOB_FAULT, QUARANTINE and DEADLINE_MISS flags raised in the last clock
  virtual uint32_t irq_events() const = 0;
  virtual void clock(const HldObsPortsIn& in) = 0;

  // false once the reference meets a case it cannot predict
  virtual bool exact() const { return true; }

  // read bits of addr that carry no defined value
  virtual uint32_t ignored_bits(uint32_t addr) const { return 0; }

  // clock of the current slot, -1 without a slot count
  virtual int64_t clock_in_slot() const { return -1; }

  // slot and slot clock of the beat that ended the last capture, false when unknown
  virtual bool capture_end(int64_t* slot, int64_t* clock) const { return false; }

  // Slot clocks, first and last possible, of the load end and the conversion fault of a starting vector,
  // and the solve clocks that a refresh adds. The specification leaves them open, so a test that resets
  // the engine in a solve slot measures them.
  virtual void set_solve_end_clocks(int64_t load_first, int64_t load_last, int64_t fault_first, int64_t fault_last,
                                    int64_t solve) {}

  // first inconsistency the reference found, empty while there is none
  virtual std::string reference_error() const { return std::string(); }
};

#endif
