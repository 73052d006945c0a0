// ============================================================================
// hld_tb_env.cpp : top-level harness, drivers and scoreboard
// ============================================================================

#include "hld_tb_env.h"

#include <cctype>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "Vhld_dfe_top.h"
#include "hld_tb_engine_ref.h"
#include "hld_tb_linear_ref.h"
#include "verilated.h"
#include "verilated_cov.h"

#if VM_COVERAGE
#include <unistd.h>
#endif

namespace {

const int kMaxMessages = 40;

int32_t sx16(uint32_t v) { return int32_t(int16_t(uint16_t(v & 0xFFFF))); }

bool same_iq(const HldIq& a, const HldIq& b) { return a.i == b.i && a.q == b.q; }

std::string iq_text(const HldIq& v) { return "(" + std::to_string(v.i) + "," + std::to_string(v.q) + ")"; }

}  // namespace

std::string hld_hex(uint32_t v) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%08X", v);
  return text;
}

// ============================================================================
// Construction
// ============================================================================
HldEnv::HldEnv(uint64_t seed, bool use_model, bool use_linear) : seed(seed), rng(seed), obs(seed) {
  trace_ = std::getenv("HLD_TB_TRACE") != nullptr;

  // Port trace for netlist comparison. A test with twin runs writes one file
  // per environment, the first under the given name.
  if (const char* path = std::getenv("HLD_TB_PORT_TRACE")) {
    static int opened = 0;
    std::string name = opened ? std::string(path) + "." + std::to_string(opened) : std::string(path);
    opened++;
    port_trace_ = std::fopen(name.c_str(), "w");
    if (!port_trace_) {
      std::fprintf(stderr, "hld_tb: cannot write the port trace %s\n", name.c_str());
      std::exit(2);
    }
  }
  context_ = new VerilatedContext;
  context_->randReset(2);
  context_->randSeed(int(seed & 0x7FFFFFFF));
  context_->fatalOnError(false);
  dut_ = new Vhld_dfe_top{context_};

  for (int p = 0; p < 4; p++) {
    if (use_model) {
#if HLD_TB_HAVE_MODEL
      refs_[p].emplace_back(new HldModelRef);
#endif
    }
    if (use_linear) refs_[p].emplace_back(new HldLinearPathRef);
    tx[p].source = [this]() { return HldIq{rng.sample(), rng.sample()}; };
  }
  if (use_model && !HLD_TB_HAVE_MODEL) fail("the transaction-level reference model is not built into this testbench");

  // engine references, the model first
  if (use_model) {
    HldPathRef* first[4];
    bool complete = true;
    for (int p = 0; p < 4; p++) {
      first[p] = refs_[p].empty() ? nullptr : refs_[p][0].get();
      complete = complete && first[p];
    }
    if (complete) {
      auto model = hld_make_engine_model(first);
      if (model) {
        engine_refs_.push_back(std::move(model));
        engine_model_ = true;
      }
    }
  }
  engine_refs_.emplace_back(new HldEngineRegsRef);

  // inputs idle, first clock unchecked because state is random before reset
  dut_->clk = 0;
  dut_->rst_n = 0;
  dut_->s_axis_tx_tvalid = 0;
  dut_->m_axis_dac_tready = 0;
  dut_->s_axis_obs_tvalid = 0;
  dut_->s_axil_awvalid = 0;
  dut_->s_axil_wvalid = 0;
  dut_->s_axil_arvalid = 0;
  dut_->s_axil_bready = 0;
  dut_->s_axil_rready = 0;
  dut_->s_axil_awprot = 0;
  dut_->s_axil_arprot = 0;
  dut_->s_axil_wstrb = 0xF;
  dut_->eval();
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  for (int p = 0; p < 4; p++)
    for (auto& ref : refs_[p]) ref->rst();
  for (auto& ref : engine_refs_) ref->rst();
  rst_prev_low_ = true;

  reset_rstn(3);
}

HldEnv::~HldEnv() {
  dut_->final();
#if VM_COVERAGE
  // Every model writes a file of its own, because twin models share the process
  static int written = 0;
  const char* dir = std::getenv("HLD_COVERAGE_DIR");
  context_->coveragep()->write(std::string(dir ? dir : ".") + "/hld_tb." + std::to_string(getpid()) + "." +
                               std::to_string(written++) + ".dat");
#endif
  delete dut_;
  delete context_;
  if (port_trace_) std::fclose(port_trace_);
}

// ============================================================================
// Port trace
// ============================================================================
// One line per DAC beat, per AXI4-Lite response and per change of the
// control outputs, all read from the ports only.
void HldEnv::port_trace(int64_t t, uint8_t tx_tready, uint8_t dac_tvalid, uint8_t dac_ready, const HldIq* dac0,
                        const HldIq* dac1) {
  const long long clock = t;
  for (int p = 0; p < 4; p++)
    if (((dac_tvalid & dac_ready) >> p) & 1)
      std::fprintf(port_trace_, "%lld dac %d %d %d %d %d\n", clock, p, dac0[p].i, dac0[p].q, dac1[p].i, dac1[p].q);
  if (dut_->s_axil_bvalid && bready_) std::fprintf(port_trace_, "%lld bresp %u\n", clock, unsigned(dut_->s_axil_bresp));
  if (dut_->s_axil_rvalid && rready_)
    std::fprintf(port_trace_, "%lld rresp %u %08X\n", clock, unsigned(dut_->s_axil_rresp), unsigned(dut_->s_axil_rdata));

  uint64_t control = uint64_t(tx_tready) | uint64_t(dac_tvalid) << 4 | uint64_t(dut_->irq & 1) << 8 |
                     uint64_t(dut_->s_axis_obs_tready & 1) << 9 | uint64_t(dut_->s_axil_awready & 1) << 10 |
                     uint64_t(dut_->s_axil_wready & 1) << 11 | uint64_t(dut_->s_axil_arready & 1) << 12 |
                     uint64_t(dut_->s_axil_bvalid & 1) << 13 | uint64_t(dut_->s_axil_rvalid & 1) << 14 |
                     uint64_t(dut_->obs_path_sel) << 16;
  if (control != port_trace_last_) std::fprintf(port_trace_, "%lld control %05llX\n", clock, (unsigned long long)control);
  port_trace_last_ = control;
}

// ============================================================================
// Checks
// ============================================================================
namespace {

// message with its numbers blanked, one key for every value
std::string failure_key(const std::string& message) {
  std::string key;
  for (size_t k = 0; k < message.size(); k++) {
    char c = message[k];
    if (c == 'x' && !key.empty() && key.back() == '#') {
      while (k + 1 < message.size() && std::isxdigit(static_cast<unsigned char>(message[k + 1]))) k++;
      continue;
    }
    if (c == '-' && k + 1 < message.size() && std::isdigit(static_cast<unsigned char>(message[k + 1]))) continue;
    bool digit = c >= '0' && c <= '9';
    if (!digit) key += c;
    else if (key.empty() || key.back() != '#') key += '#';
  }
  return key;
}

}  // namespace

// one line per distinct message, with its first clock and its count
void HldEnv::fail(const std::string& message) { record_failure(failure_key(message), message); }

// the subject keeps its numbers, so every register gets a line of its own
void HldEnv::fail_on(const std::string& subject, const std::string& message) {
  record_failure(subject + ": " + failure_key(message), subject + ": " + message);
}

void HldEnv::record_failure(const std::string& key, const std::string& message) {
  for (size_t k = 0; k < failure_keys_.size(); k++)
    if (failure_keys_[k] == key) {
      failure_counts_[k]++;
      return;
    }
  // checks of the test body keep room of their own beside the per-clock checks
  int limit = in_tick_ ? kMaxMessages : 2 * kMaxMessages;
  if (int(failure_keys_.size()) >= limit) {
    overflow_++;
    return;
  }
  failure_keys_.push_back(key);
  failure_counts_.push_back(1);
  failure_first_.push_back("clock " + std::to_string(clock_) + ": " + message);
}

std::vector<std::string> HldEnv::failures() const {
  std::vector<std::string> lines;
  for (size_t k = 0; k < failure_keys_.size(); k++)
    lines.push_back(failure_first_[k] + (failure_counts_[k] > 1 ? " [" + std::to_string(failure_counts_[k]) + " times]" : ""));
  if (overflow_) lines.push_back(std::to_string(overflow_) + " further failures of other kinds");
  return lines;
}

bool HldEnv::check(bool condition, const std::string& message) {
  if (!condition) fail(message);
  return condition;
}

bool HldEnv::reference_exact(int path) const {
  for (auto& ref : refs_[path])
    if (ref->exact()) return true;
  return false;
}

uint32_t HldEnv::probe(int path, uint32_t offset) const {
  uint32_t v = 0;
  for (auto& ref : refs_[path])
    if (ref->exact()) {
      ref->reg_read(offset, &v);
      return v;
    }
  return 0;
}

// ============================================================================
// Registers outside the path blocks
// ============================================================================
bool HldEnv::global_read(uint32_t addr, uint32_t* data, uint32_t* alternative) const {
  *alternative = 0xFFFFFFFFu;
  if (addr == HLD_IRQ_STATUS) *alternative = irq_raw_lagged_ & irq_enable_;
  if (addr == HLD_IRQ_RAW) *alternative = irq_raw_lagged_;
  switch (addr) {
    case HLD_ID: *data = HLD_ID_VALUE; return true;
    case HLD_VERSION: *data = HLD_VERSION_VALUE; return true;
    case HLD_CTRL: *data = ctrl_; return true;
    case HLD_IRQ_STATUS: *data = irq_raw_ & irq_enable_; return true;
    case HLD_IRQ_ENABLE: *data = irq_enable_; return true;
    case HLD_IRQ_RAW: *data = irq_raw_; return true;
    default: return false;
  }
}

bool HldEnv::path_read(int path, uint32_t offset, uint32_t* data, const std::string& where) {
  bool have = false, ok = false;
  uint32_t value = 0;
  for (auto& ref : refs_[path]) {
    if (!ref->exact()) continue;
    uint32_t v = 0;
    bool r = ref->reg_read(offset, &v);
    if (!have) {
      have = true;
      ok = r;
      value = v;
    } else if (r != ok || (ok && v != value)) {
      fail("references disagree on " + where + ": " + refs_[path][0]->name() + " " + (ok ? hld_hex(value) : "SLVERR") +
           ", " + ref->name() + " " + (r ? hld_hex(v) : "SLVERR"));
    }
  }
  if (!have) fail("no exact reference for the read of " + where);
  *data = value;
  return ok;
}

// ============================================================================
// Engine register names
// ============================================================================
namespace {

std::string indexed(const char* name, uint32_t index) { return std::string(name) + "[" + std::to_string(index) + "]"; }

std::string part(uint32_t addr) { return (addr & 4) ? ".im" : ".re"; }

}  // namespace

std::string hld_engine_register(uint32_t addr) {
  static const char* const kGlobal[] = {"ENG_SLOT_LEN",     "ENG_SETTLE",       "ENG_OBS_OFFSET", "ENG_NUM_BASIS",
                                        "ENG_MU",           "ENG_LAMBDA",       "ENG_FAULT_LIMIT", "ENG_NMSE_MARGIN",
                                        "ENG_NMSE_CEILING", "ENG_OBS_POWER_MIN", "ENG_SAT_LIMIT",  "ENG_CORR_MIN",
                                        "ENG_TX_POWER_MIN", "ENG_STATUS",       "ENG_SLOT_INDEX"};
  static const char* const kPath[] = {"MODE",      "JOB_PERIOD", "JOB_DEADLINE",     "JOB_PHASE", "JOB_STATUS",
                                      "FAULT_COUNT", "MISS_COUNT", "MIN_SLACK",       "LAST_NMSE", "CAPTURE_INDEX",
                                      "QUARANTINE_CLEAR", "GAIN_REF", "COMPLETE_COUNT"};
  std::string name;
  addr &= 0xFFFCu;
  if (addr >= HLD_ENG_SLOT_LEN && addr <= HLD_ENG_SLOT_INDEX) name = kGlobal[(addr - HLD_ENG_SLOT_LEN) / 4];
  else if (addr >= HLD_ENG_TERM_CFG(0) && addr <= HLD_ENG_TERM_CFG(7)) name = indexed("ENG_TERM_CFG", (addr - HLD_ENG_TERM_CFG(0)) / 4);
  else if (addr >= HLD_ENG_BASIS(0) && addr <= HLD_ENG_BASIS(31)) name = indexed("ENG_BASIS", (addr - HLD_ENG_BASIS(0)) / 4);
  else if (addr >= HLD_ENG_PATH_BASE(0) && addr < HLD_ENG_PATH_BASE(4) && (addr & 0x3F) <= 0x30)
    name = indexed(kPath[(addr & 0x3F) / 4], (addr - HLD_ENG_PATH_BASE(0)) / 0x40);
  else if (addr >= HLD_COEF_STORE(0, 0) && addr < HLD_COEF_STORE(4, 0))
    name = indexed("COEF_STORE", (addr - HLD_COEF_STORE(0, 0)) >> 8) + "[" + std::to_string((addr & 0xFF) >> 3) + "]" + part(addr);
  else if (addr >= HLD_NE_WINDOW(0) && addr < HLD_NE_WINDOW(HLD_NE_ENTRIES))
    name = indexed("NE", (addr - HLD_NE_WINDOW(0)) >> 4) + ((addr & 0xC) == 8 ? ".exp" : part(addr));
  else if (addr >= HLD_SOLVE_WINDOW(0) && addr < HLD_SOLVE_WINDOW(32)) name = indexed("CN", (addr - HLD_SOLVE_WINDOW(0)) >> 3) + part(addr);
  else if (addr >= HLD_GOOD_WINDOW(0, 0) && addr < HLD_GOOD_WINDOW(4, 0))
    name = indexed("GOOD", (addr - HLD_GOOD_WINDOW(0, 0)) >> 8) + "[" + std::to_string((addr & 0xFF) >> 3) + "]" + part(addr);
  else name = "unmapped";
  return name + " at " + hld_hex(addr);
}

// ============================================================================
// Engine status registers
// ============================================================================
// JOB_STATUS, LAST_NMSE, CAPTURE_INDEX, ENG_STATUS, MIN_SLACK, GAIN_REF and
// the counters may change at any clock of the slot in which their work ends.
// A read of one of them passes with the model's value at the start of that
// slot, at the read or at its end, field by field, so it is compared after
// the model's next slot boundary.
namespace {

const std::vector<uint32_t>& slot_final_list() {
  static const std::vector<uint32_t> list = [] {
    std::vector<uint32_t> l{HLD_ENG_STATUS};
    for (uint32_t p = 0; p < 4; p++)
      for (uint32_t a : {HLD_JOB_STATUS(p), HLD_FAULT_COUNT(p), HLD_MISS_COUNT(p), HLD_MIN_SLACK(p), HLD_LAST_NMSE(p),
                         HLD_CAPTURE_INDEX(p), HLD_GAIN_REF(p), HLD_COMPLETE_COUNT(p), HLD_ENG_DELAY(p)})
        l.push_back(a);
    return l;
  }();
  return list;
}

int slot_final_index(uint32_t addr) {
  const auto& list = slot_final_list();
  for (size_t k = 0; k < list.size(); k++)
    if (list[k] == addr) return int(k);
  return -1;
}


}  // namespace

bool HldEnv::slot_final(uint32_t addr) const { return engine_model_ && slot_final_index(addr) >= 0; }

std::vector<uint32_t> HldEnv::slot_final_values() const {
  const auto& list = slot_final_list();
  std::vector<uint32_t> values(list.size(), 0);
  for (size_t k = 0; k < list.size(); k++) values[k] = engine_refs_[0]->reg_read(list[k]).data;
  return values;
}

void HldEnv::slot_check_start(const HldAxiOpPtr& op, uint32_t addr) {
  HldEngineRef* model = engine_refs_[0].get();
  SlotCheck check;
  check.op = op;
  check.addr = addr;
  check.sampled = clock_;
  check.mask = op->exp_mask;
  check.at_read = model->reg_read(addr).data;
  check.accepted.push_back(check.at_read);
  check.slot = slot_serial_;
  int index = slot_final_index(addr);
  if (!slot_end_values_.empty()) check.accepted.push_back(slot_end_values_[size_t(index)]);

  // the first clocks of a slot still belong to the slot that just ended
  if (model->clock_in_slot() < kBoundaryClocks && slot_serial_ > 0 && !slot_end_values_.empty()) {
    check.slot = slot_serial_ - 1;
    check.accepted.push_back(slot_last_values_[size_t(index)]);
    check.at_end = slot_end_values_[size_t(index)];
    check.accepted.push_back(check.at_end);
    check.end_known = true;
  }
  op->deferred = true;
  slot_checks_.push_back(check);
}

// before: the values in the last clock of the slot that ends
void HldEnv::slot_checks_close(const std::vector<uint32_t>& before) {
  bool engine_reset = (ctrl_ & HLD_CTRL_ENGINE_RESET) != 0;
  slot_last_values_ = before;
  slot_end_values_ = engine_reset ? before : slot_final_values();
  for (auto& check : slot_checks_) {
    if (check.end_known || check.slot != slot_serial_) continue;
    check.at_end = slot_end_values_[size_t(slot_final_index(check.addr))];
    check.accepted.push_back(check.at_end);
    check.end_known = true;
  }
  slot_serial_++;
}

void HldEnv::slot_checks_settle() {
  size_t kept = 0;
  for (size_t k = 0; k < slot_checks_.size(); k++) {
    SlotCheck& check = slot_checks_[k];
    const HldAxiOp& op = *check.op;
    if (op.state == HldAxiOp::ABORTED) continue;
    if (op.state != HldAxiOp::DONE || !check.end_known) {
      slot_checks_[kept++] = check;
      continue;
    }
    if (op.resp != HLD_RESP_OKAY) continue;
    // ENG_STATUS fields change independently
    std::vector<uint32_t> fields = {check.mask};
    if (check.addr == HLD_ENG_STATUS) fields = {check.mask & 0xC0u, check.mask & 0x3F00u, check.mask & ~0x3FC0u};
    bool pass = true;
    for (uint32_t field : fields) {
      bool any = false;
      for (uint32_t v : check.accepted) any = any || ((op.rdata ^ v) & field) == 0;
      pass = pass && any;
    }
    if (!pass)
      fail_on(hld_engine_register(check.addr), "read sampled in clock " + std::to_string(check.sampled) + " answered " +
                                                   hld_hex(op.rdata) + ", expected " + hld_hex(check.at_read) +
                                                   " at the read or " + hld_hex(check.at_end) + " at the end of its slot");
  }
  slot_checks_.resize(kept);
}

bool HldEnv::engine_read(uint32_t addr, HldAxiOp* op) {
  HldEngineRead first, two_forms;
  bool have = false;
  uint32_t mask = 0xFFFFFFFFu;
  for (auto& ref : engine_refs_)
    if (ref->exact()) mask &= ~ref->ignored_bits(addr);
  for (auto& ref : engine_refs_) {
    if (!ref->exact()) continue;
    HldEngineRead r = ref->reg_read(addr);
    if (!have) {
      first = r;
      have = true;
      continue;
    }
    if (r.ok && !r.any && r.have_alternative) two_forms = r;
    // a later reference checks the first where it has a defined value
    bool agree = r.ok == first.ok;
    if (agree && r.ok && !r.any && !first.any)
      agree = ((first.data ^ r.data) & mask) == 0 || (r.have_alternative && ((first.data ^ r.alternative) & mask) == 0);
    if (!agree && !engine_disagree_reported_) {
      fail("engine references disagree on the read of " + hld_hex(addr) + ": " + engine_refs_[0]->name() + " " +
           (first.ok ? hld_hex(first.data) : "SLVERR") + ", " + ref->name() + " " + (r.ok ? hld_hex(r.data) : "SLVERR"));
      engine_disagree_reported_ = true;
    }
  }
  if (!have) {
    if (!engine_inexact_reported_) fail("no engine reference can predict the read of " + hld_hex(addr));
    engine_inexact_reported_ = true;
    op->exp_any = true;
    return true;
  }
  op->exp_any = first.any;
  op->exp_data = first.data;
  op->exp_mask = mask;
  op->have_old = first.have_old;
  op->exp_old = first.old;
  if (first.have_alternative) op->exp_alt = first.alternative;
  if (two_forms.have_alternative && first.ok && !first.any) {
    if (first.data == two_forms.data) op->exp_alt = two_forms.alternative;
    else if (first.data == two_forms.alternative) op->exp_alt = two_forms.data;
  }
  return first.ok;
}

bool HldEnv::engine_write(uint32_t addr, uint32_t data) {
  bool have = false, ok = false;
  for (auto& ref : engine_refs_) {
    bool exact_before = ref->exact();
    bool r = ref->reg_write(addr, data);
    if (!exact_before) continue;
    if (!have) {
      ok = r;
      have = true;
    } else if (r != ok && !engine_disagree_reported_) {
      fail("engine references disagree on the response to the write of " + hld_hex(data) + " to " + hld_hex(addr));
      engine_disagree_reported_ = true;
    }
  }
  if (!have && !engine_inexact_reported_) {
    fail("no engine reference can predict the write to " + hld_hex(addr));
    engine_inexact_reported_ = true;
  }
  return ok;
}

// ============================================================================
// AXI4-Lite master
// ============================================================================
HldAxiOpPtr HldEnv::post_write(uint32_t addr, uint32_t data, int64_t start, bool fixed) {
  auto op = std::make_shared<HldAxiOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->start = start;
  op->aw_delay = fixed ? 0 : rng.range(0, axi_timing.max_delay);
  op->w_delay = fixed ? 0 : rng.range(0, axi_timing.max_delay);
  write_queue_.push_back(op);
  return op;
}

HldAxiOpPtr HldEnv::post_read(uint32_t addr, int64_t start, bool fixed) {
  auto op = std::make_shared<HldAxiOp>();
  op->addr = addr;
  op->start = start;
  op->aw_delay = fixed ? 0 : rng.range(0, axi_timing.max_delay);
  read_queue_.push_back(op);
  return op;
}

bool HldEnv::wait(const HldAxiOpPtr& op, int64_t limit) {
  return run_until([&]() { return op->state == HldAxiOp::DONE || op->state == HldAxiOp::ABORTED; }, limit,
                   std::string(op->write ? "write to " : "read of ") + hld_hex(op->addr));
}

uint32_t HldEnv::write(uint32_t addr, uint32_t data) {
  auto op = post_write(addr, data);
  if (!wait(op) || op->state != HldAxiOp::DONE) return 0xFF;
  return op->resp;
}

uint32_t HldEnv::read(uint32_t addr, uint32_t* data) {
  auto op = post_read(addr);
  if (!wait(op) || op->state != HldAxiOp::DONE) return 0xFF;
  *data = op->rdata;
  return op->resp;
}

uint32_t HldEnv::rd(uint32_t addr) {
  uint32_t v = 0;
  uint32_t resp = read(addr, &v);
  check(resp == HLD_RESP_OKAY, "read of " + hld_hex(addr) + " answered " + std::to_string(resp));
  return v;
}

void HldEnv::wr_ok(uint32_t addr, uint32_t data) {
  uint32_t resp = write(addr, data);
  check(resp == HLD_RESP_OKAY, "write of " + hld_hex(data) + " to " + hld_hex(addr) + " answered " + std::to_string(resp));
}

// MISS_COUNT of every healthy path, read from the design. Every path is
// read, so twin runs with different healthy paths keep the same timing.
void HldEnv::check_health_counts() {
  for (int p = 0; p < 4; p++) {
    uint32_t misses = rd(HLD_MISS_COUNT(p));
    if (healthy_[p]) check(misses == 0, "path " + std::to_string(p) + ": healthy path reads MISS_COUNT " + std::to_string(misses));
  }
}

bool HldEnv::axi_idle() const { return !wch_.op && !rch_.op && write_queue_.empty() && read_queue_.empty(); }

void HldEnv::drive_axi() {
  awvalid_ = wvalid_ = arvalid_ = false;
  if (!rst_n_) {
    bready_ = rready_ = false;
    return;
  }
  if (!wch_.op && !write_queue_.empty() && write_queue_.front()->start <= clock_) {
    wch_ = WriteChannel();
    wch_.op = write_queue_.front();
    write_queue_.pop_front();
    wch_.op->state = HldAxiOp::ACTIVE;
    wch_.op->start = clock_;
  }
  if (!rch_.op && !read_queue_.empty() && read_queue_.front()->start <= clock_) {
    rch_ = ReadChannel();
    rch_.op = read_queue_.front();
    read_queue_.pop_front();
    rch_.op->state = HldAxiOp::ACTIVE;
    rch_.op->start = clock_;
  }
  if (wch_.op) {
    awvalid_ = wch_.op->aw_hs < 0 && clock_ >= wch_.op->start + wch_.op->aw_delay;
    wvalid_ = wch_.op->w_hs < 0 && clock_ >= wch_.op->start + wch_.op->w_delay;
    dut_->s_axil_awaddr = wch_.op->addr;
    dut_->s_axil_wdata = wch_.op->data;
  }
  if (rch_.op) {
    arvalid_ = rch_.op->ar_hs < 0 && clock_ >= rch_.op->start + rch_.op->aw_delay;
    dut_->s_axil_araddr = rch_.op->addr;
  }
  bready_ = rng.chance(axi_timing.bready);
  rready_ = rng.chance(axi_timing.rready);
}

// ============================================================================
// One clock
// ============================================================================
void HldEnv::tick() {
  const int64_t t = clock_;
  if (t >= watchdog) throw HldWatchdog{t};
  in_tick_ = true;
  // The reset ends on the first edge that samples rst_n high. Every output
  // is low in each clock that follows an edge with rst_n low, including the
  // clock in which rst_n is already high again.
  const bool forced_low = rst_prev_low_;

  // DUT outputs at the start of the clock
  const uint8_t tx_tready = dut_->s_axis_tx_tready;
  const uint8_t dac_tvalid = dut_->m_axis_dac_tvalid;
  HldIq dac0[4], dac1[4];
  for (int p = 0; p < 4; p++) {
    uint32_t w0 = dut_->m_axis_dac_tdata[2 * p];
    uint32_t w1 = dut_->m_axis_dac_tdata[2 * p + 1];
    dac0[p] = HldIq{sx16(w0), sx16(w0 >> 16)};
    dac1[p] = HldIq{sx16(w1), sx16(w1 >> 16)};
  }
  const bool awready = dut_->s_axil_awready, wready = dut_->s_axil_wready, arready = dut_->s_axil_arready;
  const bool bvalid = dut_->s_axil_bvalid, rvalid = dut_->s_axil_rvalid;
  const uint32_t bresp = dut_->s_axil_bresp, rresp = dut_->s_axil_rresp, rdata = dut_->s_axil_rdata;

  // path scoreboard
  for (int p = 0; p < 4; p++) {
    HldPathPortsOut expect{};
    bool have = false;
    for (auto& ref : refs_[p]) {
      if (!ref->exact()) continue;
      HldPathPortsOut o = ref->outputs();
      if (!have) {
        expect = o;
        have = true;
      } else if (!forced_low && (o.tx_tready != expect.tx_tready || o.dac_tvalid != expect.dac_tvalid ||
                                 (o.dac_tvalid && (!same_iq(o.dac0, expect.dac0) || !same_iq(o.dac1, expect.dac1))))) {
        if (!ref_disagree_reported_)
          fail("path " + std::to_string(p) + ": references disagree on the ports (" + refs_[p][0]->name() + " valid " +
               std::to_string(expect.dac_tvalid) + " " + iq_text(expect.dac0) + iq_text(expect.dac1) + ", " + ref->name() +
               " valid " + std::to_string(o.dac_tvalid) + " " + iq_text(o.dac0) + iq_text(o.dac1) + ")");
        ref_disagree_reported_ = true;
      }
    }
    if (!have) {
      if (!inexact_reported_[p]) fail("path " + std::to_string(p) + ": no reference can predict this configuration");
      inexact_reported_[p] = true;
      continue;
    }
    bool ready = (tx_tready >> p) & 1, valid = (dac_tvalid >> p) & 1;
    if (forced_low) expect = HldPathPortsOut{};
    if (!forced_low && !ready && !expect.tx_tready && !(probe(p, hld_offset(HLD_PATH_STATUS(0))) & HLD_PATH_STATUS_RESET_ACTIVE))
      cover("input slice full");
    if (valid && (std::abs(dac1[p].i) >= 32767 || std::abs(dac1[p].q) >= 32767)) cover("lane 1 at full scale");
    bool bad = ready != expect.tx_tready || valid != expect.dac_tvalid;
    if (valid && expect.dac_tvalid) {
      compared_beats_++;
      bad = bad || !same_iq(dac0[p], expect.dac0) || !same_iq(dac1[p], expect.dac1);
    }
    if (bad) {
      fail("path " + std::to_string(p) + ": tready/tvalid/data expected " + std::to_string(expect.tx_tready) + "/" +
             std::to_string(expect.dac_tvalid) + "/" + iq_text(expect.dac0) + iq_text(expect.dac1) + ", seen " +
             std::to_string(ready) + "/" + std::to_string(valid) + "/" + iq_text(dac0[p]) + iq_text(dac1[p]));
      mismatches_++;
    }
  }

  // global outputs
  // a flag may be set in the clock of its event or one clock after it
  bool irq_expect = !forced_low && (irq_raw_ & irq_enable_) != 0;
  bool irq_lagged = !forced_low && (irq_raw_lagged_ & irq_enable_) != 0;
  check(bool(dut_->irq) == irq_expect || bool(dut_->irq) == irq_lagged, "irq expected " + std::to_string(irq_expect));
  if (trace_) std::fprintf(stderr, "%lld irq=%d raw=%08X enable=%08X\n", (long long)t, int(dut_->irq), irq_raw_, irq_enable_);
  bool obs_ready_expect = !(ctrl_ & HLD_CTRL_ENGINE_RESET);
  uint32_t sel_expect = 0;
  bool engine_have = false;
  for (auto& ref : engine_refs_) {
    if (!ref->exact()) continue;
    if (!engine_have) {
      sel_expect = ref->obs_path_sel();
      engine_have = true;
    } else if (!forced_low && ref->obs_path_sel() != sel_expect && !engine_disagree_reported_) {
      fail("engine references disagree on obs_path_sel");
      engine_disagree_reported_ = true;
    }
    if (!forced_low) check(ref->obs_tready() == obs_ready_expect, std::string(ref->name()) + ": s_axis_obs_tready differs from CTRL.ENGINE_RESET");
  }
  if (forced_low) obs_ready_expect = false;
  check(bool(dut_->s_axis_obs_tready) == obs_ready_expect,
        "s_axis_obs_tready expected " + std::to_string(obs_ready_expect));
  if (engine_have && !forced_low) {
    const uint32_t sel = dut_->obs_path_sel;
    check(sel == sel_expect, "obs_path_sel expected " + std::to_string(sel_expect) + ", seen " + std::to_string(sel));
  }
  const uint32_t obs_sel_now = dut_->obs_path_sel;
  obs_checked++;

  bool bvalid_expect = false, rvalid_expect = false;
  if (!forced_low) {
    check(awready == !wch_.aw_held, "awready expected " + std::to_string(!wch_.aw_held));
    check(wready == !wch_.w_held, "wready expected " + std::to_string(!wch_.w_held));
    check(arready == !rch_.in_progress, "arready expected " + std::to_string(!rch_.in_progress));
    bvalid_expect = wch_.op && wch_.op->perform >= 0 && t > wch_.op->perform;
    rvalid_expect = rch_.op && rch_.op->ar_hs >= 0 && t >= rch_.op->ar_hs + 2;
    if (rch_.op && rch_.op->window && rch_.op->ar_hs >= 0) {
      // window reads: rvalid rises between 2 and 64 clocks after AR and stays
      int64_t age = t - rch_.op->ar_hs;
      if (!rch_.rvalid_risen) {
        rvalid_expect = rvalid && age >= 2 && age <= 64;
        if (!rvalid && age > 64) fail("window read of " + hld_hex(rch_.op->addr) + ": rvalid not risen 64 clocks after AR");
        if (rvalid && rvalid_expect) {
          rch_.rvalid_risen = true;
          HldAxiOp late;
          bool ok = engine_read(rch_.op->addr & 0xFFFCu, &late);
          if (ok && !late.exp_any) {
            rch_.op->have_late = true;
            rch_.op->exp_late = late.exp_data;
            rch_.op->have_late_old = late.have_old;
            rch_.op->exp_late_old = late.exp_old;
          }
        }
      }
    }
  } else {
    check(!awready && !wready && !arready, "AXI4-Lite ready high in reset");
  }
  check(bvalid == bvalid_expect, "bvalid expected " + std::to_string(bvalid_expect));
  check(rvalid == rvalid_expect, "rvalid expected " + std::to_string(rvalid_expect));
  if (context_->gotError()) {
    fail("assertion or $error reported by the design or its checkers");
    context_->gotError(false);
  }

  // drive inputs of this clock
  uint8_t tx_valid = 0, dac_ready = 0;
  HldIq tx_data[4];
  for (int p = 0; p < 4; p++) {
    HldTxDriver& d = tx[p];
    bool paused = t >= d.pause_from && t < d.pause_until;
    if (rst_n_ && !d.holding && d.enabled && !paused && !rng.chance(d.gap) && d.source) {
      d.held = d.source();
      d.holding = true;
    }
    if (rst_n_ && d.holding) tx_valid |= uint8_t(1u << p);
    tx_data[p] = d.held;
    dut_->s_axis_tx_tdata[p] = (uint32_t(d.held.i) & 0xFFFF) | (uint32_t(d.held.q) << 16);
    if (!dac[p].stalled && rng.chance(dac[p].ready)) dac_ready |= uint8_t(1u << p);
  }
  dut_->s_axis_tx_tvalid = tx_valid;
  dut_->m_axis_dac_tready = dac_ready;
  HldObsPortsIn obs_in;
  if (obs.enabled) {
    obs_in = obs.output();
    obs_in.tvalid = obs_in.tvalid && rst_n_;
  } else {
    obs_in.tvalid = rst_n_ && rng.chance(obs_valid);
    uint32_t w0 = rng.u32(), w1 = rng.u32();
    obs_in.s0 = HldIq{sx16(w0), sx16(w0 >> 16)};
    obs_in.s1 = HldIq{sx16(w1), sx16(w1 >> 16)};
  }
  dut_->s_axis_obs_tvalid = obs_in.tvalid;
  obs_taken_[t % kObsRing] = obs_in.tvalid && dut_->s_axis_obs_tready ? t : -1;
  dut_->s_axis_obs_tdata = (uint64_t(uint32_t(obs_in.s1.i) & 0xFFFF) << 32) | (uint64_t(uint32_t(obs_in.s1.q) & 0xFFFF) << 48) |
                           (uint64_t(uint32_t(obs_in.s0.i) & 0xFFFF)) | (uint64_t(uint32_t(obs_in.s0.q) & 0xFFFF) << 16);
  drive_axi();
  dut_->s_axil_awvalid = awvalid_;
  dut_->s_axil_wvalid = wvalid_;
  dut_->s_axil_arvalid = arvalid_;
  dut_->s_axil_bready = bready_;
  dut_->s_axil_rready = rready_;
  dut_->s_axil_wstrb = uint8_t(rng.u32() & 0xF);
  dut_->s_axil_awprot = uint8_t(rng.u32() & 7);
  dut_->s_axil_arprot = uint8_t(rng.u32() & 7);
  if (trace_)
    std::fprintf(stderr, "%lld rst_n=%d aw=%d/%d w=%d/%d b=%d/%d ar=%d/%d r=%d/%d tready=%x tvalid=%x\n", (long long)t,
                 int(rst_n_), int(awvalid_), int(awready), int(wvalid_), int(wready), int(bvalid), int(bready_),
                 int(arvalid_), int(arready), int(rvalid), int(rready_), tx_tready, dac_tvalid);


  if (port_trace_) port_trace(t, tx_tready, dac_tvalid, dac_ready, dac0, dac1);

  if (bvalid && !bready_) cover("bvalid held with bready low");
  if (rvalid && !rready_) cover("rvalid held with rready low");
  for (int p = 0; p < 4; p++)
    if (((dac_tvalid & ~dac_ready) >> p) & 1) cover("DAC valid held with tready low");

  // stream handshakes
  for (int p = 0; p < 4; p++) {
    if (((tx_valid & tx_tready) >> p) & 1) {
      tx[p].accepted.push_back(HldTxRecord{t, tx[p].held});
      tx[p].holding = false;
    }
    if (((dac_ready & dac_tvalid) >> p) & 1) dac[p].beats.push_back(HldDacRecord{t, dac0[p], dac1[p]});
  }
  if (obs.enabled) {
    bool beat[4];
    for (int p = 0; p < 4; p++) beat[p] = ((dac_ready & dac_tvalid) >> p) & 1;
    obs.clock(t, beat, dac0, dac1, obs_sel_now);
  }

  // AXI handshakes
  HldAxiOpPtr wdone, rdone;
  if (wch_.op) {
    if (awvalid_ && awready) wch_.op->aw_hs = t;
    if (wvalid_ && wready) wch_.op->w_hs = t;
    if (bvalid && bready_ && wch_.aw_held && wch_.w_held) {
      wch_.op->resp = bresp;
      wch_.op->resp_clock = t;
      wdone = wch_.op;
    }
  }
  if (rch_.op) {
    if (arvalid_ && arready) rch_.op->ar_hs = t;
    if (rvalid && rready_ && rch_.in_progress) {
      rch_.op->resp = rresp;
      rch_.op->rdata = rdata;
      rch_.op->resp_clock = t;
      rdone = rch_.op;
    }
  }

  // read sampled in this clock
  if (rch_.op && rch_.op->ar_hs >= 0 && rch_.op->ar_hs == t - 1 && rst_n_) {
    HldAxiOp& op = *rch_.op;
    uint32_t a = op.addr & 0xFFFCu, v = 0, alternative = 0xFFFFFFFFu;
    bool ok;
    op.window = (a >= 0x8000 && a < 0xC000) || (a >= HLD_COEF_STORE(0, 0) && a < HLD_COEF_STORE(4, 0));
    if (engine_address(a)) {
      ok = engine_read(a, &op);
      v = op.exp_data;
      alternative = op.exp_alt;
      if (ok && slot_final(a) && engine_refs_[0]->exact() && !op.own_check) slot_check_start(rch_.op, a);
    } else if (a < 0x100) ok = global_read(a, &v, &alternative);
    else if (a >= 0x1000 && a < 0x5000) ok = path_read(int(a >> 12) - 1, a & 0xFFF, &v, "read of " + hld_hex(a));
    else ok = false;
    op.expected = true;
    op.exp_resp = ok ? HLD_RESP_OKAY : HLD_RESP_SLVERR;
    op.exp_data = ok ? v : 0;
    op.exp_alt = alternative;
    if (a == HLD_IRQ_STATUS) op.irq_at_sample = dut_->irq;
  }

  // write performed in this clock
  int write_path = -1;
  uint32_t write_offset = 0, irq_clear = 0;
  bool global_write = false;
  uint32_t global_addr = 0, global_data = 0;
  if (wch_.op && wch_.aw_held && wch_.w_held && wch_.op->perform < 0 && rst_n_) {
    HldAxiOp& op = *wch_.op;
    op.perform = t;
    uint32_t a = op.addr & 0xFFFCu;
    cover(op.aw_hs < op.w_hs ? "write address before data" : op.aw_hs > op.w_hs ? "write data before address"
                                                                                 : "write address and data together");
    if (rch_.in_progress) cover("write performed with a read in progress");
    if (rch_.op && rch_.op->ar_hs == t - 1) cover("read sampled in the clock of a write");
    if (trace_) std::fprintf(stderr, "%lld write %08X <= %08X performed\n", (long long)t, a, op.data);
    bool ok = false;
    if (engine_address(a)) {
      ok = engine_write(a, op.data);
    } else if (a < 0x100) {
      ok = a == HLD_CTRL || a == HLD_IRQ_STATUS || a == HLD_IRQ_ENABLE;
      global_write = ok;
      global_addr = a;
      global_data = op.data;
      if (ok && a == HLD_IRQ_STATUS) irq_clear = op.data & HLD_IRQ_ALL_MASK;
    } else if (a >= 0x1000 && a < 0x5000) {
      int p = int(a >> 12) - 1;
      bool have = false;
      for (auto& ref : refs_[p]) {
        bool r = ref->reg_write(a & 0xFFF, op.data);
        if (!ref->exact()) continue;
        if (!have) {
          ok = r;
          have = true;
        } else if (r != ok) {
          fail("references disagree on the response to the write of " + hld_hex(op.data) + " to " + hld_hex(a));
        }
      }
      write_path = p;
      write_offset = a & 0xFFF;
      uint32_t status = probe(p, hld_offset(HLD_PATH_STATUS(0)));
      if (write_offset == hld_offset(HLD_PATH_CTRL(0)) && (op.data & HLD_PATH_CTRL_RESET)) {
        if (status & HLD_PATH_STATUS_SWAP_ARMED) cover("path reset with a swap armed");
        if (status & HLD_PATH_STATUS_COMMIT_PENDING) cover("path reset with a commit pending");
        if ((status & HLD_PATH_STATUS_DPD_WRITE_BLOCKED) && !(status & HLD_PATH_STATUS_SWAP_ARMED))
          cover("path reset in the swap drain");
      }
      bool inactive = write_offset >= hld_offset(HLD_DPD_TERM_CFG(0, 0)) && write_offset <= hld_offset(HLD_DPD_TERM_CFG(0, 7));
      inactive |= write_offset >= hld_offset(HLD_DPD_LUT(0, 0, 0));
      if (inactive && !ok && (status & HLD_PATH_STATUS_DPD_WRITE_BLOCKED) && !(status & HLD_PATH_STATUS_SWAP_ARMED))
        cover("inactive bank write refused in the drain");
      if (inactive && !ok && (status & HLD_PATH_STATUS_SWAP_ARMED)) cover("inactive bank write refused while armed");
    }
    op.expected = true;
    op.exp_resp = ok ? HLD_RESP_OKAY : HLD_RESP_SLVERR;
  }

  // event probes before the clock
  uint32_t old_uf[4], old_clip1[4], old_clip2[4], old_status[4];
  for (int p = 0; p < 4; p++) {
    old_uf[p] = probe(p, hld_offset(HLD_UNDERFLOW_COUNT(0)));
    old_clip1[p] = probe(p, hld_offset(HLD_CFR1_CLIP_COUNT(0)));
    old_clip2[p] = probe(p, hld_offset(HLD_CFR2_CLIP_COUNT(0)));
    old_status[p] = probe(p, hld_offset(HLD_PATH_STATUS(0)));
  }

  // references
  if (!rst_n_ || rst_prev_low_) {
    for (int p = 0; p < 4; p++)
      for (auto& ref : refs_[p]) ref->rst();
    for (auto& ref : engine_refs_) ref->rst();
    ctrl_ = irq_enable_ = irq_raw_ = irq_raw_lagged_ = events_previous_ = 0;
    slot_checks_.clear();
    slot_last_values_.clear();
    slot_end_values_.clear();
    for (int64_t& r : refreshed_) r = t;
    for (bool& r : refresh_started_) r = false;
  } else {
    uint32_t events = 0;
    for (int p = 0; p < 4; p++) {
      HldPathPortsIn in{bool((tx_valid >> p) & 1), tx_data[p], bool((dac_ready >> p) & 1)};
      in.tx_tdata = HldIq{int32_t(int16_t(tx_data[p].i)), int32_t(int16_t(tx_data[p].q))};
      for (auto& ref : refs_[p]) ref->clock(in);
#if HLD_TB_HAVE_MODEL
      if (obs.recording[p] && !refs_[p].empty()) {
        if (auto* model = dynamic_cast<HldModelRef*>(refs_[p][0].get())) {
          const HldTap& tap = model->path_model()->tap();
          if (tap.adv && tap.real) obs.record_tap(p, tap.lane, tap.index);
        }
      }
#endif
      if (!reference_exact(p)) continue;

      uint32_t uf = probe(p, hld_offset(HLD_UNDERFLOW_COUNT(0))), clip1 = probe(p, hld_offset(HLD_CFR1_CLIP_COUNT(0))), clip2 = probe(p, hld_offset(HLD_CFR2_CLIP_COUNT(0))), status = probe(p, hld_offset(HLD_PATH_STATUS(0)));
      bool cleared_uf = write_path == p && write_offset == hld_offset(HLD_UNDERFLOW_COUNT(0));
      bool cleared_clip = write_path == p && (write_offset == hld_offset(HLD_CFR1_CLIP_COUNT(0)) || write_offset == hld_offset(HLD_CFR2_CLIP_COUNT(0)));
      bool ev_uf = cleared_uf ? uf == 1 : uf > old_uf[p];
      bool ev_clip = clip1 > old_clip1[p] || clip2 > old_clip2[p];
      if (cleared_clip) {
        // the cleared counter holds only the event of this clock
        bool first = write_offset == hld_offset(HLD_CFR1_CLIP_COUNT(0));
        ev_clip = (first ? clip1 : clip2) == 1 || (first ? clip2 > old_clip2[p] : clip1 > old_clip1[p]);
      }
      if (ev_uf && cleared_uf) cover("underflow in the clock of its counter clear");
      if (clip1 > old_clip1[p] || (cleared_clip && write_offset == hld_offset(HLD_CFR1_CLIP_COUNT(0)) && clip1 == 1))
        cover("stage 1 pool exhausted");
      if (clip2 > old_clip2[p] || (cleared_clip && write_offset == hld_offset(HLD_CFR2_CLIP_COUNT(0)) && clip2 == 1))
        cover("stage 2 pool exhausted");
      if (ev_uf) events |= HLD_IRQ_UNDERFLOW(p);
      if (ev_clip) events |= HLD_IRQ_CFR_CLIP(p);
      if ((old_status[p] ^ status) & HLD_PATH_STATUS_DPD_BANK) events |= HLD_IRQ_SWAP_DONE(p);
      if ((old_status[p] ^ status) & HLD_PATH_STATUS_CFR_BANK) events |= HLD_IRQ_CFR_SWITCH(p);
    }
    HldObsPortsIn engine_in = obs_in;
    engine_in.tvalid = obs_in.tvalid && !(ctrl_ & HLD_CTRL_ENGINE_RESET);
    bool engine_events_taken = false;
    std::vector<uint32_t> before;
    if (engine_model_) before = slot_final_values();
    for (auto& ref : engine_refs_) {
      bool was_exact = ref->exact();
      ref->clock(engine_in);
      if (was_exact && !engine_events_taken) {
        events |= ref->irq_events() & HLD_IRQ_ALL_MASK;
        engine_events_taken = true;
      }
    }
    if (engine_model_ && engine_refs_[0]->clock_in_slot() == 0) slot_checks_close(before);
    engine_errors();
    if (irq_clear & events) cover("interrupt flag clear meeting its event");
    irq_raw_ = (irq_raw_ & ~irq_clear) | events;
    irq_raw_lagged_ = (irq_raw_lagged_ & ~irq_clear) | events_previous_;
    events_previous_ = events;
    if (global_write && global_addr == HLD_CTRL) {
      ctrl_ = global_data & HLD_CTRL_ENGINE_RESET;
      for (auto& ref : engine_refs_) ref->set_engine_reset(ctrl_ != 0);
    }
    if (global_write && global_addr == HLD_IRQ_ENABLE) irq_enable_ = global_data & HLD_IRQ_ALL_MASK;

    // healthy paths, the refresh interval counted between swaps in ADAPT
    for (int p = 0; p < 4; p++) {
      uint32_t mode = (probe(p, hld_offset(HLD_PATH_STATUS(0))) >> HLD_PATH_STATUS_MODE_SHIFT) & 3;
      bool idle = mode != HLD_MODE_ADAPT || (ctrl_ & HLD_CTRL_ENGINE_RESET);
      if (idle) refresh_started_[p] = false;
      if (idle || (events & HLD_IRQ_SWAP_DONE(p))) refreshed_[p] = t;
      if (!idle && (events & HLD_IRQ_SWAP_DONE(p))) refresh_started_[p] = true;
      if (!healthy_[p]) continue;
      if (events & HLD_IRQ_DEADLINE_MISS(p)) fail("path " + std::to_string(p) + ": healthy path counted a deadline miss");
      // the first swap, the starting vector, may take up to twice the interval
      int64_t limit = refresh_started_[p] ? kRefreshLimit : 2 * kRefreshLimit;
      if (t - refreshed_[p] > limit && !refresh_reported_[p]) {
        fail("path " + std::to_string(p) + ": healthy path in ADAPT not refreshed for " + std::to_string(limit) +
             " clocks, last swap or start of ADAPT in clock " + std::to_string(refreshed_[p]));
        refresh_reported_[p] = true;
      }
    }
  }

  // completions
  if (wdone) {
    if (wdone->expected && wdone->resp != wdone->exp_resp) {
      std::string message = "write of " + hld_hex(wdone->data) + " answered " + std::to_string(wdone->resp) +
                            ", expected " + std::to_string(wdone->exp_resp);
      uint32_t a = wdone->addr & 0xFFFCu;
      if (engine_address(a)) fail_on(hld_engine_register(a), message);
      else fail("write of " + hld_hex(wdone->data) + " to " + hld_hex(wdone->addr) + " answered " +
                std::to_string(wdone->resp) + ", expected " + std::to_string(wdone->exp_resp));
    }
    wdone->state = HldAxiOp::DONE;
    wch_ = WriteChannel();
  } else if (wch_.op) {
    if (wch_.op->aw_hs == t) wch_.aw_held = true;
    if (wch_.op->w_hs == t) wch_.w_held = true;
  }
  if (rdone) {
    auto same = [&](uint32_t expected) { return ((rdone->rdata ^ expected) & rdone->exp_mask) == 0; };
    // an old window word, sign-extended
    auto same_old = [&](uint32_t word) { return rdone->rdata == uint32_t(int32_t(word << 8) >> 8); };
    bool data_ok = rdone->resp != HLD_RESP_OKAY || rdone->deferred || rdone->own_check || rdone->exp_any ||
                   same(rdone->exp_data) || same(rdone->exp_alt) || (rdone->have_late && same(rdone->exp_late)) ||
                   (rdone->have_old && same_old(rdone->exp_old)) ||
                   (rdone->have_late_old && same_old(rdone->exp_late_old));
    if (rdone->expected && (rdone->resp != rdone->exp_resp || !data_ok)) {
      std::string message = "read answered " + std::to_string(rdone->resp) + " " + hld_hex(rdone->rdata) + ", expected " +
                             std::to_string(rdone->exp_resp) + " " + hld_hex(rdone->exp_data);
      uint32_t a = rdone->addr & 0xFFFCu;
      if (engine_address(a)) fail_on(hld_engine_register(a), message);
      else fail("read of " + hld_hex(rdone->addr) + " answered " + std::to_string(rdone->resp) + " " + hld_hex(rdone->rdata) +
                ", expected " + std::to_string(rdone->exp_resp) + " " + hld_hex(rdone->exp_data));
    }
    if ((rdone->addr & 0xFFFCu) == HLD_IRQ_STATUS && rdone->resp == HLD_RESP_OKAY)
      check(rdone->irq_at_sample == (rdone->rdata != 0), "irq differs from the OR of IRQ_STATUS");
    rdone->state = HldAxiOp::DONE;
    rch_ = ReadChannel();
  } else if (rch_.op && rch_.op->ar_hs == t) {
    rch_.in_progress = true;
  }

  // rst_n drops every transaction in flight
  if (!rst_n_) {
    if (wch_.op) wch_.op->state = HldAxiOp::ABORTED;
    if (rch_.op) rch_.op->state = HldAxiOp::ABORTED;
    wch_ = WriteChannel();
    rch_ = ReadChannel();
  }
  slot_checks_settle();

  // clock edge
  dut_->rst_n = rst_n_;
  dut_->eval();
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);
  rst_prev_low_ = !rst_n_;
  clock_++;
  in_tick_ = false;
}

// ============================================================================
// Engine reference errors
// ============================================================================
void HldEnv::engine_errors() {
  for (auto& ref : engine_refs_) {
    std::string error = ref->reference_error();
    if (!error.empty() && !engine_error_reported_) {
      fail(std::string(ref->name()) + ": " + error);
      engine_error_reported_ = true;
    }
  }
}

// ============================================================================
// Running
// ============================================================================
void HldEnv::run(int64_t clocks) {
  for (int64_t i = 0; i < clocks; i++) tick();
}

bool HldEnv::run_until(const std::function<bool()>& done, int64_t limit, const std::string& what) {
  for (int64_t i = 0; i < limit; i++) {
    if (done()) return true;
    tick();
  }
  if (done()) return true;
  fail("watchdog: " + what + " not finished within " + std::to_string(limit) + " clocks");
  throw HldWatchdog{clock_};
}

void HldEnv::reset_rstn(int clocks) {
  rst_n_ = false;
  run(clocks);
  rst_n_ = true;
  // the clock whose edge first samples rst_n high is still in reset
  run(1);
}
