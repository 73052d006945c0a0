// ============================================================================
// hld_tb_tests.h : named top-level tests
// ============================================================================

#ifndef HLD_TB_TESTS_H
#define HLD_TB_TESTS_H

#include <cstdint>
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

#endif
