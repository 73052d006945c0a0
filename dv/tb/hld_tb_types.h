// ============================================================================
// hld_tb_types.h : testbench port types and reference interface
// ============================================================================

#ifndef HLD_TB_TYPES_H
#define HLD_TB_TYPES_H

#include <cstdint>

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

 private:
  HldTxPathModel model;
};
#endif

#endif
