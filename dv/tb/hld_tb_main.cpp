// ============================================================================
// hld_tb_main.cpp : top-level testbench entry
// ============================================================================

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>

#include "hld_tb_tests.h"
#include "verilated.h"

namespace {

// cover points every full run must reach
const char* const kCoverPoints[] = {
    "write address before data",
    "write data before address",
    "write address and data together",
    "write performed with a read in progress",
    "read sampled in the clock of a write",
    "bvalid held with bready low",
    "rvalid held with rready low",
    "access in the first clock after rst_n",
    "access in the first clock after a path reset",
    "input slice full",
    "DAC valid held with tready low",
    "lane 1 at full scale",
    "input gap over 10,000 clocks",
    "underflow in the clock of its counter clear",
    "interrupt flag clear meeting its event",
    "SWAP_REQ performed in a boundary clock",
    "inactive bank write refused while armed",
    "inactive bank write refused in the drain",
    "path reset with a swap armed",
    "path reset in the swap drain",
    "path reset with a commit pending",
    "stage 1 pool exhausted",
    "stage 2 pool exhausted",
    "carrier switch inside a burst of peaks",
    "null bank with no carrier",
    "null bank with D <= 0",
    "null bank with zero weight",
    "SWAP_REQ in the clock of a capture start",
    "access in the first clock after an engine reset",
    "access in the first clock after rst_n in mid-job",
};

std::map<std::string, int64_t> g_covers;

bool run_one(const HldTestInfo& test, uint64_t seed) {
  auto start = std::chrono::steady_clock::now();
  std::vector<std::string> failures, figures;
  int64_t clocks = 0, beats = 0;
  HldEnv env(seed, test.needs_model || HLD_TB_HAVE_MODEL, test.linear_ok);
  env.watchdog = test.watchdog;
  try {
    if (!test.needs_model || HLD_TB_HAVE_MODEL) test.body(env);
  } catch (const HldWatchdog& w) {
    env.fail("cycle watchdog expired, test stopped");
  }
  if (env.compared_beats() == 0) env.fail("no DAC beat was compared against a reference");
  clocks = env.now();
  beats = env.compared_beats();
  failures = env.failures();
  figures = env.figures();
  for (auto& kv : env.covers()) g_covers[kv.first] += kv.second;
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

  bool pass = failures.empty();
  std::printf("%s %s seed=%llu clocks=%lld beats=%lld time=%.1fs\n", pass ? "PASS" : "FAIL", test.name,
              (unsigned long long)seed, (long long)clocks, (long long)beats, seconds);
  for (auto& f : figures) std::printf("    %s\n", f.c_str());
  for (auto& f : failures) std::printf("    failure: %s\n", f.c_str());
  std::fflush(stdout);
  return pass;
}

void usage() {
  std::printf("usage: hld_tb --all | --list | --runs | --test NAME [--seed N]\n");
}

// counts of this process, summed over processes by the test script
int print_covers() {
  int missing = 0;
  for (const char* point : kCoverPoints) {
    std::printf("    cover %-45s %lld\n", point, (long long)g_covers[point]);
    if (g_covers[point] == 0) missing++;
  }
  return missing;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string name;
  bool all = false, list = false, runs = false, have_seed = false;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--all")) all = true;
    else if (!std::strcmp(argv[i], "--list")) list = true;
    else if (!std::strcmp(argv[i], "--runs")) runs = true;
    else if (!std::strcmp(argv[i], "--test") && i + 1 < argc) name = argv[++i];
    else if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0), have_seed = true;
    else if (argv[i][0] != '+') {
      usage();
      return 2;
    }
  }

  if (list) {
    for (auto& t : hld_tests()) std::printf("%s\n", t.name);
    return 0;
  }
  if (runs) {
    for (auto& t : hld_tests())
      for (uint64_t s : t.seeds) std::printf("%s %llu\n", t.name, (unsigned long long)s);
    return 0;
  }

  int passed = 0, failed = 0;
  for (auto& t : hld_tests()) {
    if (!all && name != t.name) continue;
    if (all || !have_seed) {
      for (uint64_t s : t.seeds) (run_one(t, s) ? passed : failed)++;
    } else {
      (run_one(t, seed) ? passed : failed)++;
    }
  }
  if (passed + failed > 0) {
    int missing = print_covers();
    if (all) {
      std::printf("%s coverage points=%d missing=%d\n", missing ? "FAIL" : "PASS", int(sizeof(kCoverPoints) / sizeof(kCoverPoints[0])),
                  missing);
      (missing ? failed : passed)++;
    }
  }
  if (passed + failed == 0) {
    std::printf("hld_tb: no test named '%s'\n", name.c_str());
    usage();
    return 2;
  }
  std::printf("hld_tb: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
