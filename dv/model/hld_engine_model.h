// ============================================================================
// hld_engine_model.h : fixed-point model of the adaptation engine
// ============================================================================

#ifndef HLD_ENGINE_MODEL_H
#define HLD_ENGINE_MODEL_H

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

#include "hld_tx_model.h"

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int kHldEngPaths       = 4;
constexpr int kHldEngBeats       = 2048;
constexpr int kHldEngSamples     = 4096;
constexpr int kHldEngSegment     = 512;
constexpr int kHldEngMaxBasis    = 32;
constexpr int kHldEngNeEntries   = 560;
constexpr int kHldEngAlignLen    = 3968;
constexpr int kHldEngCorrLen     = 1024;
constexpr int kHldEngCorrLags    = 65;

enum HldEngOutcome {
  kHldOutNone        = 0,
  kHldOutCommitted   = 1,
  kHldOutRolledBack  = 2,
  kHldOutCaptureGap  = 3,
  kHldOutFeedback    = 4,
  kHldOutSaturation  = 5,
  kHldOutAlignment   = 6,
  kHldOutSolver      = 7,
  kHldOutConversion  = 8,
  kHldOutOverrun     = 9,
  kHldOutNoSignal    = 10,
  kHldOutDropped     = 11,
};

bool hld_eng_outcome_is_fault(int outcome);

// ----------------------------------------------------------------------------
// Arithmetic of section 6
// ----------------------------------------------------------------------------
struct HldEngCoef {
  int32_t re = 0;
  int32_t im = 0;
};

struct HldEngBasis {
  int count = 0;
  int term[kHldEngMaxBasis] = {};
  int power[kHldEngMaxBasis] = {};
  int sig_delay[kHldDpdTerms] = {};
  int env_delay[kHldDpdTerms] = {};
};

int32_t hld_eng_r(int bin, int power);
int32_t hld_eng_fd(int frac, int tap);
int32_t hld_eng_log(uint64_t value);
int32_t hld_eng_nmse(uint64_t error_energy, uint64_t signal_energy);
uint32_t hld_eng_index(const HldIq& sample);

// Gain CORDIC: (x, y) sets the phase, start_u the magnitude. x_final is the final X.
void hld_eng_cordic(int64_t x, int64_t y, int64_t start_u, int64_t* u, int64_t* v, int64_t* x_final);

// Held loop delay of one path (ENG_DELAY)
struct HldEngHeldDelay {
  bool held = false;
  int delay = 0;
};

struct HldEngAlign {
  int outcome = kHldOutNone;
  int lag = 0;
  // estimate of this capture, and whether it became the held delay
  int estimate = 0;
  bool acquired = false;
  int64_t cm[kHldEngCorrLags] = {};
  int64_t eu = 0;
  int64_t ey = 0;
  int delay = 0;
  int li = 0;
  int frac = 0;
  std::vector<HldIq> ya;
  int shift = 0;
  int64_t gain_re = 0;
  int64_t gain_im = 0;
  uint32_t gain_ref = 0;
  bool latched = false;
  std::vector<HldIq> error;
  uint64_t ee = 0;
  uint64_t eu2 = 0;
  int32_t nmse = 0;
};

// latch: GAIN_REF is 0 at an ADAPT capture. held, when given, is the path's held delay, used and updated.
HldEngAlign hld_eng_align(const std::vector<HldIq>& u, const std::vector<HldIq>& y, uint32_t corr_min,
                          uint32_t gain_ref, bool latch, HldEngHeldDelay* held = nullptr);

// ENG_DELAY read-back
uint32_t hld_eng_delay_word(const HldEngHeldDelay& held);

struct HldEngEntry {
  int64_t re = 0;
  int64_t im = 0;
  int exp = 0;
};

HldEngEntry hld_eng_bfp(int64_t re, int64_t im);

struct HldEngNormal {
  int count = 0;
  std::vector<HldEngEntry> a;
  std::vector<HldEngEntry> b;
  int highest_bin = 0;
  const HldEngEntry& at(int i, int j) const;
};

int hld_eng_highest_bin(const std::vector<HldIq>& u);

// Bin above which a set solved on a capture with highest bin Hr is filled
int hld_eng_fill_bin(int highest_bin);

HldEngNormal hld_eng_accumulate(const std::vector<HldIq>& u, const std::vector<HldIq>& error,
                                const HldEngBasis& basis, const HldEngCoef* applied, int applied_bin,
                                uint32_t mu);

struct HldEngSolve {
  bool fault = false;
  std::vector<int> diag_exp;
  int b_exp = 0;
  std::vector<HldEngCoef> cn;
};

// applied: vector of the set applied during the capture, the centre of the regularization (null for zero)
HldEngSolve hld_eng_solve(const HldEngNormal& normal, uint32_t lambda, const HldEngCoef* applied = nullptr);

struct HldEngTables {
  uint32_t term_cfg[kHldDpdTerms] = {};
  int32_t lut_re[kHldDpdTerms][kHldLutDepth] = {};
  int32_t lut_im[kHldDpdTerms][kHldLutDepth] = {};
};

// false on a conversion fault, fill_bin from hld_eng_fill_bin (63 for the starting vector)
bool hld_eng_convert(const HldEngCoef* cn, const HldEngBasis& basis, const uint32_t* term_cfg, int fill_bin,
                     HldEngTables* tables);

// ----------------------------------------------------------------------------
// Engine model
// ----------------------------------------------------------------------------
class HldEngineModel {
 public:
  enum JobKind { kMonitor = 0, kAdapt = 1, kStart = 2 };

  struct JobRecord {
    int path = 0;
    int slot = -1;
    int outcome = kHldOutNone;
    int nmse = 0;
    uint32_t capture_index = 0;
    int kind = kMonitor;
    int release = 0;
    int deadline = 0;
    int complete_slot = -1;
    bool missed = false;
    bool captured = false;
    bool solved = false;
    // a starting vector converted in the solve slot, which the solve window shows
    bool converted = false;
    int lag = 0;
    int delay = 0;
    int estimate = 0;
    bool acquired = false;
    int highest_bin = 0;
    int applied = 0;
    uint32_t gain_ref = 0;
    std::vector<HldEngCoef> cn;
  };

  struct CaptureData {
    int path = -1;
    int slot = -1;
    std::vector<HldIq> u;
    std::vector<HldIq> y;
  };

  explicit HldEngineModel(HldTxPathModel* paths[kHldEngPaths]);
  void rst();
  void set_engine_reset(bool held);
  bool reg_write(uint32_t addr, uint32_t data);
  bool reg_read(uint32_t addr, uint32_t* data) const;
  uint32_t obs_path_sel() const { return obs_sel_; }
  bool obs_tready() const { return !engine_reset_; }
  bool engine_owns(int path) const { return mode_[path & 3] == 2; }
  void clock(bool obs_tvalid, const HldIq& obs0, const HldIq& obs1);
  uint32_t irq_events() const { return irq_events_; }

  // Inspection
  const std::vector<JobRecord>& jobs() const { return jobs_; }
  uint32_t slot_index() const { return slot_; }
  uint32_t clock_in_slot() const { return slot_clock_; }
  const CaptureData& last_capture() const { return last_capture_; }
  const HldEngNormal& last_normal() const { return normal_; }
  HldEngBasis basis() const { return make_basis(); }
  bool quarantined(int path) const { return health_[path & 3].quarantined; }
  int effective_mode(int path) const { return mode_[path & 3]; }
  const HldEngHeldDelay& held_delay(int path) const { return held_[path & 3]; }
  // Last good window word while the health monitor may still be writing it: the word of the vector before
  // this slot's change, from the capture end to the slot end. For the solve window, the word of the
  // starting vector that a conversion in this slot may already have written, or of the vector of work
  // that an engine reset cut around its end.
  bool good_word_before(uint32_t addr, uint32_t* value) const;

  // Slot clocks, first and last possible, in which the solve-slot work of a starting-vector job reaches
  // its outcome: the load end and a conversion fault. A refresh adds the solve clocks. The specification
  // gives none of them, so an engine reset in a solve slot relies on these. A clock left at -1 spans the
  // whole slot.
  struct SolveEndClocks {
    int64_t load_first = -1;
    int64_t load_last = -1;
    int64_t fault_first = -1;
    int64_t fault_last = -1;
    int64_t solve = 0;
  };
  void set_solve_end_clocks(const SolveEndClocks& clocks) { solve_end_ = clocks; }

  const std::string& model_error() const { return error_; }
  // Slot clock of the first transmit clock of this slot's capture, or -1
  int64_t capture_start_clock() const { return capture_start_clock_; }
  // Slot and slot clock of the beat that ended the last capture, slot -1 before the first
  int64_t capture_end_slot() const { return capture_end_slot_; }
  int64_t capture_end_clock() const { return capture_end_clock_; }

  // Address map
  static constexpr uint32_t kTermCfgBase = 0x0140;
  static constexpr uint32_t kBasisBase   = 0x0180;

  // ENG_STATUS capture busy and solve busy
  static constexpr uint32_t kStatusBusyMask = 0x3Fu;

  // A slot lasts ENG_SLOT_LEN clocks, but at least this many
  static constexpr uint32_t kSlotLenMin = 64;

  // Slot clocks of the boundary steps and of the capture start
  static constexpr uint32_t kModeClock     = 1;
  static constexpr uint32_t kReleaseClock  = 2;
  static constexpr uint32_t kSlackClock    = 3;
  static constexpr uint32_t kDispatchClock = 4;
  static constexpr uint32_t kCaptureClock  = 5;
  static constexpr uint32_t kSelectClock   = 6;

  // Clocks from a capture end to the hand-over of a held swap, and the slot clock of the hand-over after
  // an abort
  static constexpr int kHandOverDelay = 7;
  static constexpr int kAbortHandOver = 2;

  // The checks of a beat report this many clocks after it. A job whose checks are still in flight at the
  // end of its dispatch slot ends in the given clock of the next slot.
  static constexpr int kCheckLatency = 7;
  static constexpr uint32_t kDrainEndClock = 7;

  // Clocks from the capture end e to the held-delay decision and to the alignment end, and from there to
  // the accumulation end
  static constexpr int kDelayDecision = 5453;
  static constexpr int kAlignEnd = 13628;
  static int accumulate_clocks(int basis);

  // A job that took GAIN_REF 0 latches at its alignment end. The held-delay decision reads HELD and DH as
  // they stand at the start of its clock and writes them in the same clock, shown from the clock after.
  static constexpr int kGainLatchDelay = kAlignEnd;
  static constexpr int kHeldReadDelay = kDelayDecision;
  static constexpr int kHeldWriteDelay = kDelayDecision;

 private:
  enum JobState { kIdle = 0, kPending, kCapture, kSolve, kWaitSwap };
  enum Applied { kAppliedOther = 0, kAppliedGood, kAppliedCandidate };
  enum CapturePhase { kSettle = 0, kWaitStart, kRunning, kDone };

  struct PendingWrite {
    uint32_t addr;
    uint32_t data;
  };

  // Engine configuration that a job takes in clock 5 of its dispatch slot
  struct JobConfig {
    uint32_t num_basis = 0;
    uint32_t basis[kHldEngMaxBasis] = {};
    uint32_t term_cfg[kHldDpdTerms] = {};
    uint32_t mu = 0x8000;
    uint32_t lambda = 0;
    uint32_t corr_min = 0x4000;
    uint32_t nmse_margin = 0x300;
    uint32_t nmse_ceiling = 0xF600;
    uint32_t fault_limit = 4;
    uint32_t gain_ref = 0x8000;
  };

  struct Job {
    JobState state = kIdle;
    int kind = kMonitor;
    int release = 0;
    int deadline = 0;
    int slot = 0;
    int record = -1;
    // decided in the capture slot
    bool ended = false;
    int outcome = kHldOutNone;
    bool roll_back = false;
    bool solve = false;
    // published at the end of the capture slot
    bool have_index = false;
    uint32_t index = 0;
    bool captured = false;
    int bin = 0;
    bool have_nmse = false;
    int32_t nmse = 0;
    int32_t latched_gain = -1;
    HldEngNormal normal;
    bool have_config = false;
    JobConfig config;
    // starting vector of a kStart job, taken with the configuration
    std::vector<HldEngCoef> start;
    // clock of the beat that ended the capture, and checks in flight past the slot end
    int64_t capture_end = -1;
    bool draining = false;
    // clocks of the alignment and accumulation ends, -1 when none is due
    int64_t align_due = -1;
    int64_t accumulate_due = -1;
  };

  // Beat at the actuator input of one path in one clock
  struct TapRecord {
    bool adv = false;
    bool real = false;
    bool armed = false;
    uint32_t index = 0;
    HldIq lane[2] = {{0, 0}, {0, 0}};
  };

  struct ClockRecord {
    TapRecord tap[kHldEngPaths];
    bool obs_valid = false;
    HldIq obs[2] = {{0, 0}, {0, 0}};
  };

  struct Capture {
    bool active = false;
    int path = 0;
    CapturePhase phase = kSettle;
    // taken in the capture start clock
    uint32_t settle = 0;
    uint32_t offset = 0;
    uint32_t tx_power_min = 0;
    uint32_t obs_power_min = 0;
    uint32_t sat_limit = 0;
    uint32_t settled = 0;
    uint32_t first_clock = 0;
    std::vector<HldIq> u;
    std::vector<HldIq> y;
    int64_t seg_power_u = 0;
    int64_t seg_power_y = 0;
    uint32_t seg_sat = 0;
    int tx_beats = 0;
    int obs_beats = 0;
  };

  struct Health {
    bool have_good = false;
    std::vector<HldEngCoef> good = std::vector<HldEngCoef>(kHldEngMaxBasis);
    int good_bin = 63;
    std::vector<HldEngCoef> candidate = std::vector<HldEngCoef>(kHldEngMaxBasis);
    int candidate_bin = 63;
    int applied = kAppliedOther;
    bool have_reference = false;
    int32_t reference = 0;
    bool quarantined = false;
    uint32_t consecutive = 0;
  };

  void clear_runtime();
  void apply_write(const PendingWrite& write);
  void boundary(int next_slot);
  void release_jobs();
  void check_slack();
  void dispatch();
  void begin_capture();
  void end_capture_slot(int path);
  // Outcome of the solve-slot work of a job and what it loads, without side effects
  struct SolveResult {
    int outcome = kHldOutCommitted;
    bool solved = false;
    std::vector<HldEngCoef> cn;
    std::vector<HldEngCoef> vector = std::vector<HldEngCoef>(kHldEngMaxBasis);
    int bin = 63;
    HldEngTables tables;
  };
  SolveResult solve_result(int path);
  void load_tables(int path, const HldEngTables& tables);
  void show_start_vector(int path, const std::vector<HldEngCoef>& vector);
  void end_solve_slot(int path);
  void cut_solve_slot(int path);
  void store_through_reset(Job& job, const SolveResult& result);
  void end_drained_job(int path);
  void work_ends();
  void publish_capture(int path);
  void finish_job(int path, int outcome, int last_slot);
  void record_outcome(int path, int outcome);
  void count_miss(int path);
  ClockRecord record_clock(bool obs_tvalid, const HldIq& obs0, const HldIq& obs1) const;
  void capture_step(const ClockRecord& record, uint32_t clock);
  void capture_end(int outcome, int64_t hand_over_clock);
  void release_hold(int path, int64_t hand_over_clock);
  void hand_over(int64_t through);
  int64_t slot_start_clock() const { return (int64_t)clock_ - (int64_t)slot_clock_; }
  uint32_t slot_len_taken() const { return std::max(slot_len_, kSlotLenMin); }
  void model_fail(const std::string& what);
  void analyse(int path);
  void decide_modes();
  void update_modes();
  int owner_mode(int path) const;
  void publish_status(int path);
  void set_hold(int path, bool hold);
  int basis_count() const;
  HldEngBasis make_basis() const;

  // Job configuration, GAIN_REF latch and last good window outside ADAPT
  JobConfig register_config() const;
  const JobConfig& job_config(int path);
  static HldEngBasis config_basis(const JobConfig& config);
  void take_job_config();
  void schedule_gain_latch(int path, int64_t clock, uint32_t value);
  void latch_gain();
  void keep_good_window(int path);
  void take_release_rule();
  void capture_analysed(int path);
  void held_delay_step();
  uint32_t eng_status() const;

  HldTxPathModel* paths_[kHldEngPaths];
  bool engine_reset_ = false;
  bool restart_due_ = false;

  // Configuration
  uint32_t slot_len_ = 180000;
  uint32_t settle_ = 256;
  uint32_t obs_offset_ = 64;
  uint32_t num_basis_ = 0;
  uint32_t mu_ = 0x8000;
  uint32_t lambda_ = 0;
  uint32_t fault_limit_ = 4;
  uint32_t nmse_margin_ = 0x300;
  uint32_t nmse_ceiling_ = 0xF600;
  uint32_t obs_power_min_ = 0x100;
  uint32_t sat_limit_ = 8;
  uint32_t corr_min_ = 0x4000;
  uint32_t tx_power_min_ = 0x40;
  uint32_t basis_cfg_[kHldEngMaxBasis] = {};
  uint32_t term_cfg_[kHldDpdTerms] = {};
  uint32_t mode_req_[kHldEngPaths] = {};
  uint32_t period_[kHldEngPaths] = {};
  uint32_t deadline_[kHldEngPaths] = {};
  uint32_t phase_[kHldEngPaths] = {};
  uint32_t gain_ref_[kHldEngPaths] = {};
  HldEngCoef store_[kHldEngPaths][kHldEngMaxBasis];

  // Status and counters
  uint32_t outcome_[kHldEngPaths] = {};
  uint32_t fault_count_[kHldEngPaths] = {};
  uint32_t miss_count_[kHldEngPaths] = {};
  int32_t min_slack_[kHldEngPaths] = {};
  int32_t last_nmse_[kHldEngPaths] = {};
  uint32_t capture_index_[kHldEngPaths] = {};
  uint32_t complete_count_[kHldEngPaths] = {};
  HldEngEntry ne_window_[kHldEngNeEntries];
  HldEngCoef cn_window_[kHldEngMaxBasis];
  int last_solve_path_ = 0;
  int last_capture_bin_ = 0;

  // Scheduler
  uint32_t slot_len_active_ = 180000;
  uint32_t slot_ = 0;
  uint32_t slot_clock_ = 0;
  uint64_t clock_ = 0;
  uint32_t obs_sel_ = 0;
  int mode_[kHldEngPaths] = {};
  Job job_[kHldEngPaths];
  bool arm_next_[kHldEngPaths] = {};
  // previous job not completed after step 1 of this boundary
  bool busy_at_release_[kHldEngPaths] = {};
  // path state seen by the mode change: job after step 1, swap armed in clock 0
  bool busy_at_mode_[kHldEngPaths] = {};
  bool armed_at_mode_[kHldEngPaths] = {};
  // mode taken in clock 1, decided at the end of clock 0, or -1
  int mode_due_[kHldEngPaths] = {-1, -1, -1, -1};
  bool released_ = false;
  int capture_path_ = -1;
  int solve_path_ = -1;
  Capture capture_;
  Health health_[kHldEngPaths];
  bool good_moving_[kHldEngPaths] = {};
  std::vector<HldEngCoef> good_before_[kHldEngPaths];
  HldEngHeldDelay held_[kHldEngPaths];
  HldEngNormal normal_;

  // Configuration of a path's job before its dispatch, taken from the registers
  JobConfig config_scratch_;
  // GAIN_REF latch: clock and value, -1 without one, and GAIN_REF writes of this clock
  int64_t gain_latch_clock_[kHldEngPaths] = {-1, -1, -1, -1};
  uint32_t gain_latch_value_[kHldEngPaths] = {};
  bool gain_written_[kHldEngPaths] = {};
  // Last good window while the path has no last good set of its own
  std::vector<HldEngCoef> kept_good_[kHldEngPaths];
  // Starting vector of a load in this solve slot, which the window may already show
  bool start_moving_[kHldEngPaths] = {};
  std::vector<HldEngCoef> start_vector_[kHldEngPaths];
  // Starting vector of a load cut by an engine reset that may have ended before it, which the window may
  // show until the next change
  SolveEndClocks solve_end_;
  bool cut_open_[kHldEngPaths] = {};
  std::vector<HldEngCoef> cut_vector_[kHldEngPaths];
  // Solve window after a conversion or solve cut by an engine reset, until the window next changes
  bool solve_open_ = false;
  std::vector<HldEngCoef> solve_open_vector_;
  // Held delay: state at the start of this clock, clears of this clock, the decision of each capture
  HldEngHeldDelay held_start_[kHldEngPaths];
  bool held_cleared_[kHldEngPaths] = {};
  int64_t held_capture_end_[kHldEngPaths] = {-1, -1, -1, -1};
  int64_t held_read_clock_[kHldEngPaths] = {-1, -1, -1, -1};
  int64_t held_write_clock_[kHldEngPaths] = {-1, -1, -1, -1};
  HldEngHeldDelay held_seen_[kHldEngPaths];
  HldEngHeldDelay held_next_[kHldEngPaths];
  // JOB_PERIOD and JOB_PHASE taken in clock 3 for the next release
  uint32_t period_taken_[kHldEngPaths] = {4, 4, 4, 4};
  uint32_t phase_taken_[kHldEngPaths] = {0, 1, 2, 3};

  // Events of the current clock, for the counters and the interrupt flags
  uint32_t irq_events_ = 0;
  bool ev_fault_[kHldEngPaths] = {};
  bool ev_miss_[kHldEngPaths] = {};
  bool ev_complete_[kHldEngPaths] = {};

  // Software swap requests held, and the clock at which they go to the path, or -1
  bool hold_[kHldEngPaths] = {};
  int64_t hand_over_[kHldEngPaths] = {-1, -1, -1, -1};

  std::vector<PendingWrite> pending_;
  std::vector<JobRecord> jobs_;
  CaptureData last_capture_;
  // Work products of the capture slot, published at its end
  HldEngAlign align_;

  int64_t capture_start_clock_ = -1;
  int64_t capture_end_slot_ = -1;
  int64_t capture_end_clock_ = -1;
  std::string error_;
};

#endif
