// ============================================================================
// hld_tb_env.h : top-level harness, drivers and scoreboard
// ============================================================================

#ifndef HLD_TB_ENV_H
#define HLD_TB_ENV_H

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "hld_dfe_regs.h"
#include "hld_tb_obs.h"
#include "hld_tb_types.h"

class Vhld_dfe_top;
class VerilatedContext;

// ============================================================================
// Random numbers
// ============================================================================
class HldRng {
 public:
  explicit HldRng(uint64_t seed) : gen_(seed) {}
  uint32_t u32() { return uint32_t(gen_()); }
  int range(int lo, int hi) { return lo + int(gen_() % uint64_t(hi - lo + 1)); }
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && double(gen_() >> 11) * (1.0 / 9007199254740992.0) < p); }
  int16_t sample() { return int16_t(u32() & 0xFFFF); }

 private:
  std::mt19937_64 gen_;
};

// ============================================================================
// AXI4-Lite transactions
// ============================================================================
struct HldAxiOp {
  enum State { QUEUED, ACTIVE, DONE, ABORTED };
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  int64_t start = 0;
  int aw_delay = 0;
  int w_delay = 0;
  State state = QUEUED;
  int64_t aw_hs = -1;
  int64_t w_hs = -1;
  int64_t perform = -1;
  int64_t ar_hs = -1;
  int64_t resp_clock = -1;
  uint32_t resp = 0;
  uint32_t rdata = 0;
  bool expected = false;
  uint32_t exp_resp = 0;
  uint32_t exp_data = 0;
  uint32_t exp_alt = 0xFFFFFFFFu;
  uint32_t exp_mask = 0xFFFFFFFFu;
  bool irq_at_sample = false;

  // engine windows answer late and may be sampled until rvalid rises
  bool window = false;
  bool exp_any = false;
  bool have_late = false;
  uint32_t exp_late = 0;

  // last good window word during its update, the word of the old vector
  bool have_old = false;
  uint32_t exp_old = 0;
  bool have_late_old = false;
  uint32_t exp_late_old = 0;

  // engine status read, compared once its slot has ended
  bool deferred = false;

  // read data checked by the test itself, the response still by the harness
  bool own_check = false;
};
using HldAxiOpPtr = std::shared_ptr<HldAxiOp>;

struct HldAxiTiming {
  int max_delay = 0;
  double bready = 1.0;
  double rready = 1.0;
};

// ============================================================================
// Stream records
// ============================================================================
struct HldTxRecord {
  int64_t clock;
  HldIq sample;
};
struct HldDacRecord {
  int64_t clock;
  HldIq s0;
  HldIq s1;
};

struct HldTxDriver {
  double gap = 0.0;
  int64_t pause_from = 0;
  int64_t pause_until = -1;
  bool enabled = true;
  std::function<HldIq()> source;
  bool holding = false;
  HldIq held{0, 0};
  std::vector<HldTxRecord> accepted;
};

struct HldDacSink {
  double ready = 1.0;
  bool stalled = false;
  std::vector<HldDacRecord> beats;
};

// ============================================================================
// Environment
// ============================================================================
class HldEnv {
 public:
  HldEnv(uint64_t seed, bool use_model, bool use_linear);
  ~HldEnv();
  const uint64_t seed;

  // clocking
  void tick();
  void run(int64_t clocks);
  bool run_until(const std::function<bool()>& done, int64_t limit, const std::string& what);
  int64_t now() const { return clock_; }
  void reset_rstn(int clocks);
  void set_rstn(bool value) { rst_n_ = value; }

  // register access
  HldAxiOpPtr post_write(uint32_t addr, uint32_t data, int64_t start = 0, bool fixed = false);
  HldAxiOpPtr post_read(uint32_t addr, int64_t start = 0, bool fixed = false);
  bool wait(const HldAxiOpPtr& op, int64_t limit = 4000);
  uint32_t write(uint32_t addr, uint32_t data);
  uint32_t read(uint32_t addr, uint32_t* data);
  uint32_t rd(uint32_t addr);
  void wr_ok(uint32_t addr, uint32_t data);
  bool axi_idle() const;

  // checks
  void fail(const std::string& message);
  void fail_on(const std::string& subject, const std::string& message);
  bool check(bool condition, const std::string& message);
  bool failed() const { return !failure_keys_.empty(); }
  std::vector<std::string> failures() const;
  void note(const std::string& figure) { figures_.push_back(figure); }
  void cover(const std::string& point) { covers_[point]++; }
  const std::map<std::string, int64_t>& covers() const { return covers_; }
  int64_t watchdog = 2000000;
  bool engine_model() const { return engine_model_; }
  HldPathRef* path_ref(int path) const { return refs_[path].empty() ? nullptr : refs_[path][0].get(); }
  HldEngineRef* engine_ref() const { return engine_refs_.empty() ? nullptr : engine_refs_[0].get(); }
  const std::vector<std::string>& figures() const { return figures_; }
  int64_t mismatches() const { return mismatches_; }

  // A healthy path counts no deadline miss and, while in ADAPT, swaps at
  // least every 2 ms. Tests that fault or starve a path mark it unhealthy.
  void mark_unhealthy(int path) { healthy_[path & 3] = false; }
  bool healthy(int path) const { return healthy_[path & 3]; }
  void check_health_counts();
  int64_t compared_beats() const { return compared_beats_; }
  bool reference_exact(int path) const;

  // stimulus
  HldRng rng;
  HldAxiTiming axi_timing;
  HldTxDriver tx[4];
  HldDacSink dac[4];
  double obs_valid = 0.5;
  HldObsChain obs;

  // independent observations
  int64_t obs_checked = 0;
  // an observed beat was accepted in this clock, for the last kObsRing clocks
  bool obs_taken(int64_t clock) const { return clock >= 0 && obs_taken_[clock % kObsRing] == clock; }
  uint32_t irq_raw_model() const { return irq_raw_; }

 private:
  struct WriteChannel {
    HldAxiOpPtr op;
    bool aw_held = false;
    bool w_held = false;
    bool b_seen = false;
  };
  struct ReadChannel {
    HldAxiOpPtr op;
    bool in_progress = false;
    bool r_seen = false;
    bool rvalid_risen = false;
  };
  struct SlotCheck {
    HldAxiOpPtr op;
    uint32_t addr = 0;
    uint64_t slot = 0;
    int64_t sampled = 0;
    uint32_t mask = 0xFFFFFFFFu;
    uint32_t at_read = 0;
    std::vector<uint32_t> accepted;
    bool end_known = false;
    uint32_t at_end = 0;
  };

  void drive_axi();
  void engine_errors();
  bool global_read(uint32_t addr, uint32_t* data, uint32_t* alternative) const;
  bool path_read(int path, uint32_t offset, uint32_t* data, const std::string& where);
  bool engine_read(uint32_t addr, HldAxiOp* op);
  bool engine_write(uint32_t addr, uint32_t data);
  bool engine_address(uint32_t addr) const { return (addr >= 0x0100 && addr < 0x1000) || (addr >= 0x8000 && addr < 0xC000); }
  uint32_t probe(int path, uint32_t offset) const;
  void record_failure(const std::string& key, const std::string& message);

  // engine status registers, final at the slot end
  bool slot_final(uint32_t addr) const;
  std::vector<uint32_t> slot_final_values() const;
  void slot_check_start(const HldAxiOpPtr& op, uint32_t addr);
  void slot_checks_close(const std::vector<uint32_t>& before);
  void slot_checks_settle();

  VerilatedContext* context_;
  Vhld_dfe_top* dut_;
  std::vector<std::unique_ptr<HldPathRef>> refs_[4];
  std::vector<std::unique_ptr<HldEngineRef>> engine_refs_;
  bool engine_model_ = false;
  bool engine_error_reported_ = false;
  bool engine_inexact_reported_ = false;
  bool engine_disagree_reported_ = false;
  int64_t clock_ = 0;
  bool in_tick_ = false;
  bool trace_ = false;
  std::FILE* port_trace_ = nullptr;
  void port_trace(int64_t t, uint8_t tx_tready, uint8_t dac_tvalid, uint8_t dac_ready, const HldIq* dac0, const HldIq* dac1);
  uint64_t port_trace_last_ = ~uint64_t(0);
  bool rst_n_ = true;
  bool rst_prev_low_ = false;

  // reads sampled in this many clocks of a slot belong to the slot before
  static constexpr int64_t kBoundaryClocks = 8;
  std::vector<SlotCheck> slot_checks_;
  uint64_t slot_serial_ = 0;
  std::vector<uint32_t> slot_last_values_;
  std::vector<uint32_t> slot_end_values_;

  // global registers
  uint32_t ctrl_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t irq_raw_ = 0;
  uint32_t irq_raw_lagged_ = 0;
  uint32_t events_previous_ = 0;

  // AXI master
  std::deque<HldAxiOpPtr> write_queue_;
  std::deque<HldAxiOpPtr> read_queue_;
  WriteChannel wch_;
  ReadChannel rch_;
  bool awvalid_ = false, wvalid_ = false, arvalid_ = false, bready_ = false, rready_ = false;

  std::vector<std::string> failure_keys_;
  std::vector<std::string> failure_first_;
  std::vector<int64_t> failure_counts_;
  int64_t overflow_ = 0;
  std::vector<std::string> figures_;
  std::map<std::string, int64_t> covers_;
  int64_t mismatches_ = 0;
  int64_t compared_beats_ = 0;
  bool inexact_reported_[4] = {false, false, false, false};

  static constexpr int64_t kObsRing = 1024;
  int64_t obs_taken_[kObsRing] = {};

  // healthy paths
  static constexpr int64_t kRefreshLimit = 737280;
  bool healthy_[4] = {true, true, true, true};
  bool refresh_reported_[4] = {false, false, false, false};
  bool refresh_started_[4] = {false, false, false, false};
  int64_t refreshed_[4] = {0, 0, 0, 0};
  bool ref_disagree_reported_ = false;
};

std::string hld_hex(uint32_t v);

// name and address of an engine register or window entry
std::string hld_engine_register(uint32_t addr);

struct HldWatchdog {
  int64_t clock;
};

// path register offset within its block
constexpr uint32_t hld_offset(uint32_t addr) { return addr & 0xFFFu; }

#endif
