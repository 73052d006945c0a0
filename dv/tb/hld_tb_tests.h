// ============================================================================
// hld_tb_tests.h : named top-level tests
// ============================================================================

#ifndef HLD_TB_TESTS_H
#define HLD_TB_TESTS_H

#include <cstdint>
#include <string>
#include <vector>

#include "hld_tb_env.h"

struct HldTestInfo {
  const char* name;
  void (*body)(HldEnv& env);
  bool needs_model;
  bool linear_ok;
  std::vector<uint64_t> seeds;
  int64_t watchdog;
};

const std::vector<HldTestInfo>& hld_tests();

// folder of the build, where the tests write their files
std::string hld_build_dir();

// engine tests, appended to the list
void hld_add_engine_tests(std::vector<HldTestInfo>* list);

// linearization and held delay tests, appended to the list
void hld_add_lin_tests(std::vector<HldTestInfo>* list);
// interpolator, interrupt and boundary tests, appended to the list
void hld_add_unit_tests(std::vector<HldTestInfo>* list);
// coverage tests, appended to the list
void hld_add_coverage_tests(std::vector<HldTestInfo>* list);
// register meetings at their deciding clocks, appended to the list
void hld_add_meeting_tests(std::vector<HldTestInfo>* list);
// engine job timing tests, appended to the list
void hld_add_time_tests(std::vector<HldTestInfo>* list);
// signed read-back, held swap requests and short resets, appended to the list
void hld_add_register_tests(std::vector<HldTestInfo>* list);
// solve window read across a starting-vector copy, appended to the list
void hld_add_window_tests(std::vector<HldTestInfo>* list);
// starting vectors that fail their conversion, appended to the list
void hld_add_conversion_tests(std::vector<HldTestInfo>* list);
// engine reset while a solved vector is stored, appended to the list
void hld_add_reset_save_tests(std::vector<HldTestInfo>* list);
// random starting-vector faults and solve window reads, appended to the list
void hld_add_conv_probe_tests(std::vector<HldTestInfo>* list);
// consecutive faults and quarantine across mode changes, appended to the list
void hld_add_health_tests(std::vector<HldTestInfo>* list);
// read-back of every engine register word, appended to the list
void hld_add_regread_tests(std::vector<HldTestInfo>* list);
// engine resets around the load end of a starting vector, appended to the list
void hld_add_load_end_tests(std::vector<HldTestInfo>* list);
// engine reset around the judgement of a candidate, appended to the list
void hld_add_judge_reset_tests(std::vector<HldTestInfo>* list);
// engine reset at a job end in clock 7, appended to the list
void hld_add_reset_audit_tests(std::vector<HldTestInfo>* list);
// engine reset at the clock-7 swap back of a late capture, appended to the list
void hld_add_late_reset_tests(std::vector<HldTestInfo>* list);
// engine reset beside a job end, appended to the list
void hld_add_reset_hold_tests(std::vector<HldTestInfo>* list);
// random engine resets against the solve and last good windows, appended to the list
void hld_add_reset_probe_tests(std::vector<HldTestInfo>* list);
// job period of 0, appended to the list
void hld_add_period_tests(std::vector<HldTestInfo>* list);
// inactive bank writes, swaps and path resets at their deciding clocks, appended to the list
void hld_add_bank_edge_tests(std::vector<HldTestInfo>* list);

#endif
