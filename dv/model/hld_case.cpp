// ============================================================================
// hld_case.cpp : waveform case loader and model drivers
// ============================================================================

#include "hld_case.h"

#include <fstream>
#include <map>
#include <sstream>

std::string hld_load_case(const std::string& dir, HldCase* result) {
  *result = HldCase();

  // Settings
  std::ifstream config(dir + "/config.txt");
  if (!config) return "cannot open " + dir + "/config.txt";
  std::map<std::string, std::vector<std::string>> keys;
  std::string line;
  while (std::getline(config, line)) {
    std::istringstream fields(line);
    std::string key, value;
    if (!(fields >> key)) continue;
    while (fields >> value) keys[key].push_back(value);
    if (keys[key].empty()) return "no value for " + key;
  }

  auto number = [&](const std::string& key, long* value) -> bool {
    auto it = keys.find(key);
    if (it == keys.end()) return false;
    *value = std::stol(it->second[0]);
    return true;
  };

  long samples = 0, value = 0;
  if (!number("samples", &samples) || samples <= 0) return "missing samples";
  if (!number("thresh1", &value)) return "missing thresh1";
  result->shadow.thresh[0] = (uint32_t)value;
  if (!number("thresh2", &value)) return "missing thresh2";
  result->shadow.thresh[1] = (uint32_t)value;
  if (keys.count("rms")) result->rms = std::stod(keys["rms"][0]);

  for (int c = 0; c < kHldNumCarriers; c++) {
    std::string prefix = "car" + std::to_string(c) + "_";
    HldCarrierShadow& car = result->shadow.carrier[c];
    if (!number(prefix + "enable", &value)) continue;
    car.enable = value != 0;
    if (!number(prefix + "freq", &value)) return "missing " + prefix + "freq";
    car.freq = (int32_t)value;
    if (!number(prefix + "weight", &value)) return "missing " + prefix + "weight";
    car.weight = (uint32_t)value;
    auto proto = keys.find(prefix + "proto");
    if (proto == keys.end() || proto->second.size() != (size_t)kHldProtoLen) return "bad " + prefix + "proto";
    for (int k = 0; k < kHldProtoLen; k++) car.proto[k] = std::stoi(proto->second[k]);
  }

  // Samples
  std::ifstream input(dir + "/input.txt");
  if (!input) return "cannot open " + dir + "/input.txt";
  long i = 0, q = 0;
  while (input >> i >> q) result->input.push_back(HldIq{(int32_t)i, (int32_t)q});
  if ((long)result->input.size() != samples) return "input.txt does not hold the stated sample count";
  return "";
}

HldDoubleConfig hld_double_config(const HldCfrShadow& shadow) {
  HldDoubleConfig config;
  config.thresh[0] = shadow.thresh[0];
  config.thresh[1] = shadow.thresh[1];
  for (int c = 0; c < kHldNumCarriers; c++) {
    config.carrier[c].enable = shadow.carrier[c].enable;
    config.carrier[c].freq = shadow.carrier[c].freq;
    config.carrier[c].weight = shadow.carrier[c].weight;
    for (int k = 0; k < kHldProtoLen; k++) config.carrier[c].proto[k] = shadow.carrier[c].proto[k] / 32768.0;
  }
  return config;
}

std::string hld_run_fixed(const HldCase& input, HldFixedRun* result) {
  *result = HldFixedRun();
  HldTxPathModel model;
  HldPathPortsIn idle = {false, {0, 0}, true};

  // Shadow and commit
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  writes.push_back({0x040, input.shadow.thresh[0]});
  writes.push_back({0x044, input.shadow.thresh[1]});
  for (int c = 0; c < kHldNumCarriers; c++) {
    const HldCarrierShadow& car = input.shadow.carrier[c];
    writes.push_back({0x050u + 16u * c, car.enable ? 1u : 0u});
    writes.push_back({0x054u + 16u * c, (uint32_t)car.freq & 0xFFFFu});
    writes.push_back({0x058u + 16u * c, car.weight});
    for (int k = 0; k < kHldProtoLen; k++) writes.push_back({0x100u + 128u * c + 4u * k, (uint32_t)car.proto[k] & 0xFFFFu});
  }
  writes.push_back({0x048, 1});
  for (const auto& write : writes) {
    if (!model.reg_write(write.first, write.second)) return "register write refused";
    model.clock(idle);
  }

  // Wait for the switch, then restart the path so that sample 0 is the first input
  uint32_t status = 0;
  for (int k = 0; k < 2000; k++) {
    model.reg_read(0x004, &status);
    if (!(status & (1u << 7))) break;
    model.clock(idle);
  }
  if (status & (1u << 7)) return "commit never reached its switch";
  model.reg_write(0x000, 1);
  model.clock(idle);
  model.reg_write(0x000, 0);
  model.clock(idle);

  // Stream
  size_t sent = 0;
  const size_t total = input.input.size();
  uint64_t limit = model.clock_count() + total + 1000;
  while (result->dac0.size() < total) {
    if (model.clock_count() > limit) return "output stalled";
    HldPathPortsOut out = model.outputs();
    HldPathPortsIn in = {sent < total, sent < total ? input.input[sent] : HldIq{0, 0}, true};
    if (out.tx_tready && in.tx_tvalid) sent++;
    if (out.dac_tvalid) {
      result->dac0.push_back(out.dac0);
      result->dac1.push_back(out.dac1);
    }
    model.clock(in);
  }

  uint32_t data = 0;
  model.reg_read(0x024, &data); result->pulses[0] = data;
  model.reg_read(0x028, &data); result->clips[0] = data;
  model.reg_read(0x02C, &data); result->pulses[1] = data;
  model.reg_read(0x030, &data); result->clips[1] = data;
  return "";
}
