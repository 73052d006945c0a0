// ============================================================================
// model_run.cpp : run both path models on a waveform case
// ============================================================================

#include <cstdio>
#include <string>

#include "hld_case.h"

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: model_run CASE_DIR OUT_DIR\n");
    return 2;
  }
  std::string case_dir = argv[1], out_dir = argv[2];

  HldCase input;
  std::string error = hld_load_case(case_dir, &input);
  if (!error.empty()) {
    std::fprintf(stderr, "model_run: %s\n", error.c_str());
    return 1;
  }

  // Fixed point
  HldFixedRun fixed;
  error = hld_run_fixed(input, &fixed);
  if (!error.empty()) {
    std::fprintf(stderr, "model_run: fixed model: %s\n", error.c_str());
    return 1;
  }
  FILE* f = std::fopen((out_dir + "/dac_fixed.txt").c_str(), "w");
  if (!f) return 1;
  for (size_t k = 0; k < fixed.dac0.size(); k++)
    std::fprintf(f, "%d %d %d %d\n", fixed.dac0[k].i, fixed.dac0[k].q, fixed.dac1[k].i, fixed.dac1[k].q);
  std::fclose(f);

  // Double precision
  std::vector<HldComplex> x;
  for (const HldIq& s : input.input) x.emplace_back(s.i, s.q);
  HldDoubleModel model(hld_double_config(input.shadow));
  HldDoubleStats stats;
  std::vector<HldComplex> v = model.run(x, &stats);
  f = std::fopen((out_dir + "/dac_double.txt").c_str(), "w");
  if (!f) return 1;
  for (size_t k = 0; k < x.size(); k++)
    std::fprintf(f, "%.6f %.6f %.6f %.6f\n", v[2 * k].real(), v[2 * k].imag(), v[2 * k + 1].real(),
                 v[2 * k + 1].imag());
  std::fclose(f);

  std::printf("fixed:  stage 1 %u pulses %u clips, stage 2 %u pulses %u clips\n", fixed.pulses[0], fixed.clips[0],
              fixed.pulses[1], fixed.clips[1]);
  std::printf("double: stage 1 %llu pulses %llu clips, stage 2 %llu pulses %llu clips\n",
              (unsigned long long)stats.pulses[0], (unsigned long long)stats.clips[0],
              (unsigned long long)stats.pulses[1], (unsigned long long)stats.clips[1]);
  return 0;
}
