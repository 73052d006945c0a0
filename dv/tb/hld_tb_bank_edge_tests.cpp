// ============================================================================
// hld_tb_bank_edge_tests.cpp : bank writes, swaps and path resets at their deciding clocks
// ============================================================================

#include <algorithm>
#include <climits>
#include <cmath>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "hld_engine_model.h"
#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const double kFsIn = 368.64e6;
const int kRecordLen = 8192;

// DAC clock of a beat after it entered the actuator and after its sample
// was accepted, with the DAC always ready (sections 3.2 and 3.3)
const int64_t kEntryToDac = 18;
const int64_t kInputToDac = HLD_LATENCY_CLOCKS;

// drain of a swap in advances (section 4.4)
const int64_t kDrain = 16;

// status fields follow their event by up to 3 clocks (section 5.1)
const int64_t kStatusLag = 3;

std::string num(int64_t v) { return std::to_string(v); }

std::string response_name(uint32_t resp) {
  return resp == HLD_RESP_OKAY ? "OKAY" : resp == HLD_RESP_SLVERR ? "SLVERR" : num(resp);
}

// ============================================================================
// Register access at chosen clocks
// ============================================================================
// Write performed in clock aim, both channels handshaken in the clock before
HldAxiOpPtr write_at(HldEnv& env, uint32_t addr, uint32_t data, int64_t aim, const std::string& tag) {
  if (aim - 20 > env.now()) env.run(aim - 20 - env.now());
  auto op = env.post_write(addr, data, aim - 1, true);
  env.wait(op, 60000);
  env.check(op->perform == aim, tag + ": write of " + hld_hex(data) + " to " + hld_hex(addr) + " performed " +
                                    num(op->perform - aim) + " clocks from its aim");
  return op;
}

void write_okay_at(HldEnv& env, uint32_t addr, uint32_t data, int64_t aim, const std::string& tag) {
  auto op = write_at(env, addr, data, aim, tag);
  env.check(op->resp == HLD_RESP_OKAY, tag + ": write of " + hld_hex(data) + " to " + hld_hex(addr) + " answered " +
                                           response_name(op->resp));
}

// Read sampled in clock aim, compared with the references by the scoreboard
uint32_t read_at(HldEnv& env, uint32_t addr, int64_t aim, const std::string& tag) {
  if (aim - 20 > env.now()) env.run(aim - 20 - env.now());
  auto op = env.post_read(addr, aim - 1, true);
  env.wait(op, 60000);
  env.check(op->ar_hs + 1 == aim && op->resp == HLD_RESP_OKAY, tag + ": read of " + hld_hex(addr) + " sampled " +
                                                                   num(op->ar_hs + 1 - aim) + " clocks from its aim, answered " +
                                                                   response_name(op->resp));
  return op->rdata;
}

void settle(HldEnv& env) { env.run_until([&]() { return env.axi_idle(); }, 20000, "AXI4-Lite queue"); }

// SAMPLE_INDEX with the clock it was sampled in
struct Stamp {
  uint32_t value;
  int64_t clock;
};

Stamp stamp(HldEnv& env, int p) {
  auto op = env.post_read(HLD_SAMPLE_INDEX(p));
  env.wait(op);
  return Stamp{op->rdata, op->ar_hs + 1};
}

// SWAP_INDEX of a beat entering the actuator in clock t, the path advancing in every clock
uint32_t beat_index(const Stamp& s, int64_t t) { return s.value + uint32_t(t - s.clock) - HLD_DPD_INDEX_OFFSET; }

// ============================================================================
// Bank contents and the lane 0 check
// ============================================================================
// Term 0 alone, enabled without delays, with base in every entry of its
// table but one. DPD_TERM_CFG[7] holds a marker whose enable is 0.
struct Table {
  uint32_t marker = 0;
  HldIq base{65536, 0};
  HldIq entry{65536, 0};
};

struct Banks {
  Table table[2];
  int active = 0;
  int inactive() const { return active ^ 1; }
};

// Beats that entered the actuator from clock from up to clock to use table,
// or pass unchanged when the bank is not valid. With probe set, the window
// must hold a beat that reads the marked entry.
struct Window {
  std::string name;
  int64_t from;
  int64_t to;
  bool valid;
  Table table;
  bool probe;
  bool skip;
};

void open_window(std::vector<Window>* windows, const std::string& name, int64_t from, bool valid, const Table& table,
                 bool probe) {
  if (!windows->empty()) windows->back().to = from;
  windows->push_back(Window{name, from, INT64_MAX, valid, table, probe, false});
}

// beats of these clocks are left to the scoreboard
void skip_window(std::vector<Window>* windows, const std::string& name, int64_t from) {
  open_window(windows, name, from, false, Table(), false);
  windows->back().skip = true;
}

uint32_t isqrt(uint64_t v) {
  uint64_t r = uint64_t(std::sqrt(double(v)));
  while (r * r > v) r--;
  while ((r + 1) * (r + 1) <= v) r++;
  return uint32_t(r);
}

int32_t sat16(int64_t v) { return int32_t(std::max<int64_t>(-32768, std::min<int64_t>(32767, v))); }

int64_t floor_shift(int64_t v, int n) { return v >= 0 ? v >> n : -((-v + (int64_t(1) << n) - 1) >> n); }

uint32_t magnitude_index(const HldIq& u) {
  uint64_t power = uint64_t(int64_t(u.i) * u.i) + uint64_t(int64_t(u.q) * u.q);
  return std::min<uint32_t>(63, isqrt(power >> 18));
}

// output sample of section 4.4 for a bank with term 0 alone
HldIq actuate(const HldIq& u, const Table& t, int entry) {
  const HldIq& l = int(magnitude_index(u)) == entry ? t.entry : t.base;
  int64_t re = int64_t(u.i) * l.i - int64_t(u.q) * l.q;
  int64_t im = int64_t(u.i) * l.q + int64_t(u.q) * l.i;
  return HldIq{sat16(floor_shift(re + 32768, 16)), sat16(floor_shift(im + 32768, 16))};
}

// Lane 0 of every DAC beat against the table of its window. The peak
// cancellation stages pass their input unchanged while no carrier was ever
// committed, so lane 0 at the actuator is the accepted sample.
void check_lane0(HldEnv& env, int p, int entry, const std::vector<Window>& windows) {
  std::map<int64_t, HldIq> input;
  for (const HldTxRecord& a : env.tx[p].accepted) input[a.clock] = a.sample;
  std::vector<int64_t> checked(windows.size(), 0), hits(windows.size(), 0), wrong(windows.size(), 0),
      missing(windows.size(), 0);
  std::vector<std::string> first(windows.size());
  for (const HldDacRecord& b : env.dac[p].beats) {
    int64_t at = b.clock - kEntryToDac;
    size_t w = 0;
    while (w < windows.size() && !(at >= windows[w].from && at < windows[w].to)) w++;
    if (w == windows.size() || windows[w].skip) continue;
    auto it = input.find(b.clock - kInputToDac);
    if (it == input.end()) {
      missing[w]++;
      continue;
    }
    const HldIq& u = it->second;
    HldIq want = windows[w].valid ? actuate(u, windows[w].table, entry) : u;
    checked[w]++;
    if (windows[w].valid && int(magnitude_index(u)) == entry) hits[w]++;
    if (want.i != b.s0.i || want.q != b.s0.q) {
      if (!wrong[w])
        first[w] = "clock " + num(b.clock) + " (" + num(b.s0.i) + "," + num(b.s0.q) + "), (" + num(want.i) + "," +
                   num(want.q) + ") expected";
      wrong[w]++;
    }
  }
  int64_t total = 0;
  for (size_t w = 0; w < windows.size(); w++) {
    const Window& win = windows[w];
    if (win.skip) continue;
    total += checked[w];
    env.check(wrong[w] == 0, "path " + num(p) + ", " + win.name + ": " + num(wrong[w]) + " of " + num(checked[w]) +
                                 " beats differ in lane 0 from the table, first at " + first[w]);
    env.check(missing[w] == 0, "path " + num(p) + ", " + win.name + ": " + num(missing[w]) +
                                   " beats without a sample accepted " + num(kInputToDac) + " clocks before");
    if (win.probe)
      env.check(hits[w] > 0, "path " + num(p) + ", " + win.name + ": no beat read entry " + num(entry) + " in clocks " +
                                 num(win.from) + " to " + num(win.to));
  }
  env.check(total > 0, "path " + num(p) + ": no beat checked against its table");
  env.note("path " + num(p) + ": lane 0 of " + num(total) + " beats in " + num(int64_t(windows.size())) +
           " windows checked against the tables");
}

void traffic(HldEnv& env, int p) {
  env.tx[p].enabled = true;
  env.tx[p].gap = 0.0;
  env.dac[p].ready = 1.0;
  env.dac[p].stalled = false;
}

void stop_traffic(HldEnv& env) {
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.dac[p].ready = 1.0;
    env.dac[p].stalled = false;
  }
  env.run(400);
}

// every entry of term 0 and the marker into the inactive bank, by software
void load_table(HldEnv& env, int p, const Table& t, int entry) {
  env.wr_ok(HLD_DPD_TERM_CFG(p, 0), HLD_TERM_CFG(1, 0, 0));
  for (int term = 1; term < 7; term++) env.wr_ok(HLD_DPD_TERM_CFG(p, term), 0);
  env.wr_ok(HLD_DPD_TERM_CFG(p, 7), t.marker);
  env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(t.base.i) & 0x3FFFF);
  for (int i = 0; i < 64; i++)
    if (i != entry) env.wr_ok(HLD_DPD_LUT(p, 0, i), uint32_t(t.base.q) & 0x3FFFF);
  env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(t.entry.i) & 0x3FFFF);
  env.wr_ok(HLD_DPD_LUT(p, 0, entry), uint32_t(t.entry.q) & 0x3FFFF);
}

// Software swap with every beat a boundary: a request performed in clock w
// takes the beat of clock w + 1. Returns that clock.
int64_t swap_next(HldEnv& env, int p, Banks* banks, std::vector<Window>* windows, const std::string& name, bool probe) {
  settle(env);
  int64_t w = env.now() + 5;
  write_okay_at(env, HLD_SWAP_REQ(p), 1, w, name);
  banks->active ^= 1;
  open_window(windows, name, w + 1, true, banks->table[banks->active], probe);
  return w + 1;
}

// Both banks loaded by software, bank 1 on air and bank 0 inactive. The
// boundary rule must be at its reset value.
void load_both(HldEnv& env, int p, Banks* banks, std::vector<Window>* windows, int entry, const Table& first,
               const Table& second) {
  open_window(windows, "before the first swap", 0, false, Table(), false);
  banks->table[1] = first;
  load_table(env, p, first, entry);
  swap_next(env, p, banks, windows, "first loaded bank", false);
  env.run(kDrain + 10);
  banks->table[0] = second;
  load_table(env, p, second, entry);
}

// distinct marker and entry values of case k
uint32_t marker_of(int k) { return HLD_TERM_CFG(0, k & 3, (k >> 2) & 3); }

HldIq entry_of(int k, bool fresh) {
  return fresh ? HldIq{-50000 + 1700 * (k % 40), 21000 - 900 * (k % 40)} : HldIq{30000 + 2100 * (k % 40), 1100 * (k % 40)};
}

// ============================================================================
// Term and table writes around a software swap
// ============================================================================
// Path 1 advances in every clock. A BOUNDARY_PERIOD write of 100 in clock
// B - 301 places boundaries in clocks B - 300 + 100k, so a SWAP_REQ
// performed in clock B - 30 takes the beat of clock B and a second one in
// clock B + 40 the beat of clock B + 100. One DPD_TERM_CFG[7] or DPD_LUT
// write per swap is performed in a clock near the request, the swap beat
// or the 16th advance after it.
enum Anchor { kAtRequest, kAtBeat, kAtDrainEnd };

struct EdgeWrite {
  Anchor anchor;
  int64_t offset;
};

const int kLinearEntry = 63;

std::string anchor_name(Anchor a) {
  return a == kAtRequest ? "the SWAP_REQ clock" : a == kAtBeat ? "the swap beat" : "the 16th advance after the swap beat";
}

void test_swap_write_edge(HldEnv& env) {
  const int p = 1;
  const int entry = kLinearEntry;
  const int64_t period = 100;
  traffic(env, p);
  env.run(300);

  Banks banks;
  std::vector<Window> windows;
  load_both(env, p, &banks, &windows, entry, Table(), Table());

  std::vector<EdgeWrite> writes = {{kAtRequest, -3}, {kAtRequest, 3}};
  for (int64_t d = -2; d <= 2; d++) writes.push_back({kAtBeat, d});
  for (int64_t d = -2; d <= 2; d++) writes.push_back({kAtDrainEnd, d});

  int k = 0, accepted = 0, refused = 0;
  for (bool lut : {false, true}) {
    for (const EdgeWrite& c : writes) {
      std::string tag = std::string(lut ? "DPD_LUT" : "DPD_TERM_CFG[7]") + " write " + num(c.offset) + " clocks from " +
                        anchor_name(c.anchor);
      k++;

      // old values in the inactive bank, the I part of the new entry staged
      settle(env);
      Table& going = banks.table[banks.inactive()];
      going.marker = marker_of(k);
      going.entry = entry_of(k, false);
      env.wr_ok(HLD_DPD_TERM_CFG(p, 7), going.marker);
      env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(going.entry.i) & 0x3FFFF);
      env.wr_ok(HLD_DPD_LUT(p, 0, entry), uint32_t(going.entry.q) & 0x3FFFF);
      const uint32_t marker = going.marker ^ 0x1E;
      const HldIq fresh = entry_of(k, true);
      if (lut) env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(fresh.i) & 0x3FFFF);
      settle(env);
      Stamp s = stamp(env, p);

      const int64_t beat = env.now() + 400;
      const int64_t request = beat - 30;
      int64_t base = c.anchor == kAtRequest ? request : c.anchor == kAtBeat ? beat : beat + kDrain;
      int64_t at = base + c.offset;
      uint32_t addr = lut ? HLD_DPD_LUT(p, 0, entry) : HLD_DPD_TERM_CFG(p, 7);
      uint32_t data = lut ? uint32_t(fresh.q) & 0x3FFFF : marker;
      write_okay_at(env, HLD_BOUNDARY_PERIOD(p), uint32_t(period), beat - 1 - 3 * period, tag);
      HldAxiOpPtr op;
      if (at < request) op = write_at(env, addr, data, at, tag);
      write_okay_at(env, HLD_SWAP_REQ(p), 1, request, tag);
      if (at > request) op = write_at(env, addr, data, at, tag);

      // armed from the clock after the request up to the beat, then 16 advances of drain
      bool refuse = at >= request + 1 && at <= beat + kDrain;
      uint32_t wanted = refuse ? HLD_RESP_SLVERR : HLD_RESP_OKAY;
      env.check(op->resp == wanted, tag + ": answered " + response_name(op->resp) + ", " + response_name(wanted) +
                                        " expected");
      (refuse ? refused : accepted)++;

      // an accepted write lands in the bank that is inactive in its clock
      int target = at < beat ? banks.inactive() : banks.active;
      if (!refuse) {
        if (lut) banks.table[target].entry = fresh;
        else banks.table[target].marker = marker;
      }
      banks.active ^= 1;
      open_window(&windows, tag + ", after the swap beat", beat, true, banks.table[banks.active], true);

      uint32_t swap_index = read_at(env, HLD_SWAP_INDEX(p), beat + 30, tag);
      env.check(swap_index == beat_index(s, beat), tag + ": SWAP_INDEX " + num(swap_index) + ", " +
                                                       num(beat_index(s, beat)) + " expected");
      uint32_t seen = read_at(env, HLD_DPD_TERM_CFG(p, 7), beat + 33, tag);
      env.check(seen == banks.table[banks.inactive()].marker,
                tag + ": DPD_TERM_CFG[7] reads " + hld_hex(seen) + " after the swap, " +
                    hld_hex(banks.table[banks.inactive()].marker) + " expected");

      // the other bank goes on air again
      write_okay_at(env, HLD_SWAP_REQ(p), 1, beat + 40, tag);
      banks.active ^= 1;
      open_window(&windows, tag + ", after the second swap beat", beat + period, true, banks.table[banks.active], true);
      seen = read_at(env, HLD_DPD_TERM_CFG(p, 7), beat + period + 30, tag);
      env.check(seen == banks.table[banks.inactive()].marker,
                tag + ": DPD_TERM_CFG[7] reads " + hld_hex(seen) + " after the second swap, " +
                    hld_hex(banks.table[banks.inactive()].marker) + " expected");
      env.run(60);
    }
  }
  stop_traffic(env);
  check_lane0(env, p, entry, windows);
  env.note("writes accepted " + num(accepted) + ", refused " + num(refused));
}

// ============================================================================
// Drain counted in advances under DAC backpressure
// ============================================================================
// Path 3 flows without gaps. The DAC is held not ready in chosen clocks, so
// the path stops advancing one clock later and resumes one clock after
// ready returns. The advances of section 3.2 are computed here from the
// ready pattern, which also gives the swap beat and the clock of the 16th
// advance after it. DPD_TERM_CFG[7] is then written in each clock from two
// before to two after that advance.
struct Flow {
  std::vector<int64_t> advances;
  std::vector<int64_t> pops;
};

// Section 3.2 from clock from to clock to, with one real beat in the output
// slice at from and every beat real
Flow flow(int64_t from, int64_t to, const std::set<int64_t>& low) {
  Flow f;
  int out = 1;
  for (int64_t t = from; t < to; t++) {
    bool ready = low.count(t) == 0;
    bool adv = out < 2, pop = out > 0 && ready;
    if (adv) f.advances.push_back(t);
    if (pop) f.pops.push_back(t);
    out += (adv ? 1 : 0) - (pop ? 1 : 0);
  }
  return f;
}

// run to clock until with the DAC of path p not ready in the clocks of low
void run_low(HldEnv& env, int p, int64_t until, const std::set<int64_t>& low) {
  while (env.now() < until) {
    env.dac[p].stalled = low.count(env.now()) != 0;
    env.tick();
  }
  env.dac[p].stalled = false;
}

struct Stall {
  const char* name;
  std::vector<std::pair<int64_t, int64_t>> low;
  int64_t step;
};

std::set<int64_t> stall_clocks(const Stall& s, int64_t origin) {
  std::set<int64_t> low;
  for (auto& range : s.low)
    for (int64_t t = range.first; t <= range.second; t += s.step) low.insert(origin + t);
  return low;
}

void test_swap_drain_stall(HldEnv& env) {
  const int p = 3;
  const int entry = kLinearEntry;
  const int64_t period = 100;
  traffic(env, p);
  env.run(300);
  Banks banks;
  std::vector<Window> windows;
  load_both(env, p, &banks, &windows, entry, Table(), Table());

  // ready-low clocks from the nominal swap beat B0, the beat without stalls
  const std::vector<Stall> stalls = {{"stall inside the drain", {{3, 6}}, 1},
                                     {"stall around the 16th advance", {{14, 17}}, 1},
                                     {"stall at the swap beat", {{-1, 0}}, 1},
                                     {"long stall in the drain", {{2, 40}}, 1},
                                     {"ready every other clock", {{1, 39}}, 2}};
  int k = 100, cases = 0;
  int64_t stopped = 0;
  for (const Stall& st : stalls) {
    for (int64_t d = -2; d <= 2; d++) {
      std::string tag = std::string(st.name) + ", DPD_TERM_CFG[7] write " + num(d) + " clocks from the 16th advance";
      k++;
      settle(env);
      Table& going = banks.table[banks.inactive()];
      going.marker = marker_of(k);
      env.wr_ok(HLD_DPD_TERM_CFG(p, 7), going.marker);
      const uint32_t marker = going.marker ^ 0x1E;
      settle(env);
      env.run(5);
      Stamp s = stamp(env, p);

      // the steady state of a DAC always ready holds one beat in the output slice
      const int64_t b0 = s.clock + 400;
      const int64_t restart = b0 - 1 - 3 * period;
      const int64_t request = b0 - 30;
      std::set<int64_t> low = stall_clocks(st, b0);
      Flow f = flow(s.clock, b0 + 300, low);
      int64_t beat = -1, drain_end = -1;
      int64_t count = 0;
      for (size_t a = 0; a < f.advances.size(); a++) {
        int64_t t = f.advances[a];
        if (t <= restart) continue;
        if (beat < 0 && t > request && count % period == 0) {
          beat = t;
          if (a + kDrain < f.advances.size()) drain_end = f.advances[a + kDrain];
        }
        count++;
      }
      if (!env.check(beat > 0 && drain_end > 0, tag + ": placement: no swap beat or drain end computed")) return;
      int64_t before = 0;
      for (int64_t t : f.advances) before += t >= s.clock && t < beat;
      const uint32_t wanted_index = s.value + uint32_t(before) - HLD_DPD_INDEX_OFFSET;
      stopped += b0 + 300 - s.clock - int64_t(f.advances.size());

      // writes posted ahead, then run with the stalls
      const int64_t at = drain_end + d;
      if (restart - 2 > env.now()) env.run(restart - 2 - env.now());
      auto rule = env.post_write(HLD_BOUNDARY_PERIOD(p), uint32_t(period), restart - 1, true);
      auto req = env.post_write(HLD_SWAP_REQ(p), 1, request - 1, true);
      auto probe = env.post_write(HLD_DPD_TERM_CFG(p, 7), marker, at - 1, true);
      run_low(env, p, b0 + 300, low);
      env.check(rule->perform == restart && req->perform == request && probe->perform == at,
                tag + ": writes performed " + num(rule->perform - restart) + ", " + num(req->perform - request) + ", " +
                    num(probe->perform - at) + " clocks from their aims");
      env.check(req->resp == HLD_RESP_OKAY, tag + ": SWAP_REQ answered " + response_name(req->resp));
      bool refuse = at <= drain_end;
      uint32_t wanted = refuse ? HLD_RESP_SLVERR : HLD_RESP_OKAY;
      env.check(probe->resp == wanted, tag + ": answered " + response_name(probe->resp) + ", " + response_name(wanted) +
                                           " expected, swap beat in clock " + num(beat - b0) + " and 16th advance in clock " +
                                           num(drain_end - b0) + " from B0");
      if (!refuse) banks.table[banks.active].marker = marker;
      banks.active ^= 1;

      // the DAC handshakes follow the computed slice
      std::set<int64_t> pops(f.pops.begin(), f.pops.end()), seen;
      for (const HldDacRecord& b : env.dac[p].beats)
        if (b.clock >= s.clock && b.clock < b0 + 300) seen.insert(b.clock);
      env.check(seen == pops, tag + ": DAC handshakes in " + num(int64_t(seen.size())) + " clocks, " +
                                  num(int64_t(pops.size())) + " computed from section 3.2");

      uint32_t swap_index = env.rd(HLD_SWAP_INDEX(p));
      env.check(swap_index == wanted_index, tag + ": SWAP_INDEX " + num(swap_index) + ", " + num(wanted_index) + " expected");
      uint32_t read = env.rd(HLD_DPD_TERM_CFG(p, 7));
      env.check(read == banks.table[banks.inactive()].marker, tag + ": DPD_TERM_CFG[7] reads " + hld_hex(read) + ", " +
                                                                  hld_hex(banks.table[banks.inactive()].marker) + " expected");
      cases++;
    }
  }

  // A path reset inside a stalled drain clears the drain count, so a write
  // in the reset is accepted and one before it is not
  {
    const std::string tag = "path reset in a stalled drain";
    settle(env);
    Table& going = banks.table[banks.inactive()];
    going.marker = marker_of(++k);
    env.wr_ok(HLD_DPD_TERM_CFG(p, 7), going.marker);
    settle(env);
    env.run(5);
    Stamp s = stamp(env, p);
    const int64_t b0 = s.clock + 400;
    const int64_t restart = b0 - 1 - 3 * period;
    std::set<int64_t> low;
    for (int64_t t = b0 + 3; t <= b0 + 14; t++) low.insert(t);
    if (restart - 2 > env.now()) env.run(restart - 2 - env.now());
    auto rule = env.post_write(HLD_BOUNDARY_PERIOD(p), uint32_t(period), restart - 1, true);
    auto req = env.post_write(HLD_SWAP_REQ(p), 1, b0 - 31, true);
    auto early = env.post_write(HLD_DPD_TERM_CFG(p, 7), 0x02, b0 + 1, true);
    auto hold = env.post_write(HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET, b0 + 4, true);
    auto late = env.post_write(HLD_DPD_TERM_CFG(p, 7), 0x1C, b0 + 7, true);
    auto release = env.post_write(HLD_PATH_CTRL(p), 0, b0 + 10, true);
    run_low(env, p, b0 + 300, low);
    env.check(rule->perform == restart && req->perform == b0 - 30 && early->perform == b0 + 2 && hold->perform == b0 + 5 &&
                  late->perform == b0 + 8 && release->perform == b0 + 11,
              tag + ": writes not performed in their planned clocks");
    env.check(early->resp == HLD_RESP_SLVERR, tag + ": write two clocks after the swap beat answered " +
                                                  response_name(early->resp) + ", SLVERR expected");
    env.check(late->resp == HLD_RESP_OKAY, tag + ": write in the third clock of the reset answered " +
                                               response_name(late->resp) + ", OKAY expected");
    banks.table[banks.active].marker = late->resp == HLD_RESP_OKAY ? 0x1C : banks.table[banks.active].marker;
    banks.active ^= 1;
    uint32_t swap_index = env.rd(HLD_SWAP_INDEX(p));
    env.check(swap_index == beat_index(s, b0), tag + ": SWAP_INDEX " + num(swap_index) + ", " + num(beat_index(s, b0)) +
                                                   " expected");
    uint32_t read = env.rd(HLD_DPD_TERM_CFG(p, 7));
    env.check(read == 0x1C, tag + ": DPD_TERM_CFG[7] reads " + hld_hex(read) + ", 0x0000001C expected");
  }
  env.note(num(cases) + " stalled drains, " + num(stopped) + " clocks without an advance");
  stop_traffic(env);
}

// ============================================================================
// Path reset under DAC backpressure
// ============================================================================
// Path 2 flows without gaps and its DAC is held not ready until both
// slices are full. A path reset is then written, and ready returns around
// the first clock of the reset or around its release. Between resets the
// DAC carries the samples accepted after the last reset, in order, and
// nothing else.
struct ResetCase {
  const char* name;
  // ready returns this many clocks from the first clock of the reset, or
  // from the release when from_release is set
  int64_t ready_at;
  bool from_release;
};

void test_reset_backpressure(HldEnv& env) {
  const int p = 2;
  traffic(env, p);
  env.run(400);

  const int64_t held = 30;
  std::vector<ResetCase> cases;
  for (int64_t j = -1; j <= 1; j++) cases.push_back({"ready returns around the first clock of the reset", j, false});
  for (int64_t j = -2; j <= 2; j++) cases.push_back({"ready returns around the release", j, true});

  // first and last clock of each reset, and the first ready-low clock before it
  struct Reset {
    int64_t first, release, stall;
  };
  std::vector<Reset> resets;
  for (const ResetCase& c : cases) {
    std::string tag = std::string(c.name) + ", " + num(c.ready_at);
    settle(env);
    const int64_t start = env.now() + 20;
    const int64_t first = start + 40;
    const int64_t release = first + held - 1;
    int64_t ready = (c.from_release ? release : first) + c.ready_at;
    std::set<int64_t> low;
    for (int64_t t = start; t < ready; t++) low.insert(t);
    auto hold = env.post_write(HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET, first - 2, true);
    auto unhold = env.post_write(HLD_PATH_CTRL(p), 0, release - 1, true);
    auto index = env.post_read(HLD_SAMPLE_INDEX(p), release + 1, true);
    run_low(env, p, release + 500, low);
    env.check(hold->perform == first - 1 && unhold->perform == release && index->ar_hs == release + 1,
              tag + ": accesses not performed in their planned clocks");
    env.check(hold->resp == HLD_RESP_OKAY && unhold->resp == HLD_RESP_OKAY, tag + ": PATH_CTRL writes refused");
    env.check(index->rdata == 1, tag + ": SAMPLE_INDEX sampled in the second clock after the reset reads " +
                                     num(index->rdata) + ", 1 expected");
    resets.push_back({first, release, start});

    // nothing accepted or delivered in the reset, a sample taken in the first clock after it
    int64_t inside = 0;
    bool taken = false;
    for (const HldTxRecord& a : env.tx[p].accepted) {
      inside += a.clock >= first && a.clock <= release;
      taken |= a.clock == release + 1;
    }
    for (const HldDacRecord& b : env.dac[p].beats) inside += b.clock >= first && b.clock <= release;
    env.check(inside == 0, tag + ": " + num(inside) + " stream transfers inside the path reset");
    env.check(taken, tag + ": no sample accepted in the first clock after the path reset");
    env.run(200);
  }

  // each stretch between resets delivers a prefix of its own samples, at the constant latency once ready
  int64_t delivered = 0;
  for (size_t s = 0; s <= resets.size(); s++) {
    int64_t lo = s == 0 ? 0 : resets[s - 1].release + 1;
    int64_t hi = s == resets.size() ? INT64_MAX : resets[s].first;
    int64_t ready_until = s == resets.size() ? INT64_MAX : resets[s].stall;
    std::vector<HldTxRecord> in;
    std::vector<HldDacRecord> out;
    for (const HldTxRecord& a : env.tx[p].accepted)
      if (a.clock >= lo && a.clock < hi) in.push_back(a);
    for (const HldDacRecord& b : env.dac[p].beats)
      if (b.clock >= lo && b.clock < hi) out.push_back(b);
    std::string where = "stretch " + num(int64_t(s)) + " from clock " + num(lo);
    env.check(out.size() <= in.size(), where + ": " + num(int64_t(out.size())) + " beats for " + num(int64_t(in.size())) +
                                           " samples");
    int64_t bad = 0, late = 0;
    for (size_t k = 0; k < std::min(in.size(), out.size()); k++) {
      bad += in[k].sample.i != out[k].s0.i || in[k].sample.q != out[k].s0.q;
      if (s > 0 && out[k].clock < ready_until) late += out[k].clock - in[k].clock != kInputToDac;
    }
    env.check(bad == 0, where + ": " + num(bad) + " beats differ from the samples accepted since the reset");
    env.check(late == 0, where + ": " + num(late) + " beats not delivered " + num(kInputToDac) + " clocks after their sample");
    if (s > 0) env.check(!out.empty(), where + ": no beat delivered after the reset");
    delivered += int64_t(out.size());
  }

  // A swap armed before a reset takes the beat of the 200th advance after
  // it. With the DAC not ready after the release the path stops with both
  // output entries full long before that advance.
  {
    const std::string tag = "swap armed across a reset, DAC not ready after it";
    Table t;
    t.base = HldIq{60000, 5000};
    t.entry = HldIq{60000, 5000};
    load_table(env, p, t, kLinearEntry);
    env.wr_ok(HLD_BOUNDARY_PERIOD(p), 1000);
    env.wr_ok(HLD_BOUNDARY_OFFSET(p), 200);
    settle(env);
    const int64_t first = env.now() + 40;
    const int64_t release = first + held - 1;
    std::set<int64_t> low;
    for (int64_t t2 = release + 1; t2 < release + 400; t2++) low.insert(t2);
    auto request = env.post_write(HLD_SWAP_REQ(p), 1, first - 21, true);
    auto hold = env.post_write(HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET, first - 2, true);
    auto unhold = env.post_write(HLD_PATH_CTRL(p), 0, release - 1, true);
    auto armed = env.post_read(HLD_PATH_STATUS(p), release + 299, true);
    auto after = env.post_read(HLD_PATH_STATUS(p), release + 699, true);
    run_low(env, p, release + 800, low);
    env.check(request->perform == first - 20 && hold->perform == first - 1 && unhold->perform == release,
              tag + ": writes not performed in their planned clocks");
    env.check(request->resp == HLD_RESP_OKAY && hold->resp == HLD_RESP_OKAY && unhold->resp == HLD_RESP_OKAY,
              tag + ": SWAP_REQ or PATH_CTRL write refused");
    env.check((armed->rdata & HLD_PATH_STATUS_SWAP_ARMED) != 0,
              tag + ": PATH_STATUS " + hld_hex(armed->rdata) + " 300 clocks after the release, swap armed expected");
    env.check((after->rdata & HLD_PATH_STATUS_SWAP_ARMED) == 0 && (after->rdata & HLD_PATH_STATUS_DPD_VALID) != 0,
              tag + ": PATH_STATUS " + hld_hex(after->rdata) + " 700 clocks after the release, swap taken expected");
    uint32_t swap_index = env.rd(HLD_SWAP_INDEX(p));
    const uint32_t wanted = 200u - HLD_DPD_INDEX_OFFSET;
    env.check(swap_index == wanted, tag + ": SWAP_INDEX " + num(swap_index) + ", " + num(wanted) + " expected");
  }
  env.note(num(int64_t(resets.size())) + " resets under backpressure, " + num(delivered) + " beats checked");
  stop_traffic(env);
}


// ============================================================================
// Engine set-up
// ============================================================================
// slot clock of obs_path_sel and the hand-over delay of a held request (section 6.2)
const int64_t kSelectClock = HldEngineModel::kSelectClock;
const int64_t kHandOver = HldEngineModel::kHandOverDelay;
const int64_t kObsOffset = 64;
const int64_t kWindowBeats = 2048;

// the multitone reads this entry of lane 0 often
const int kEngineEntry = 15;

struct EngineSet {
  int path = 0;
  uint32_t slot_len = 5000;
  uint32_t settle = 256;
  uint32_t mode = HLD_MODE_OFF;
  uint32_t period = 8;
  uint32_t deadline = 4;
  uint32_t phase = 0;
  HldIq start{65536, 0};
};

bool engine_ready(HldEnv& env) {
  bool ok = true;
  if (!env.engine_model()) ok = env.check(false, "the engine model is not built into this testbench");
  if (!env.obs.available()) ok = env.check(false, "the PA model is not built into this testbench") && ok;
  return ok;
}

// multitone on path p alone, its PA observed
void drive_multitone(HldEnv& env, int p) {
  auto record =
      std::make_shared<std::vector<HldIq>>(hld_tb_multitone(env.seed * 7919 + 1, kRecordLen, kFsIn, 36e6, 8000.0));
  auto next = std::make_shared<size_t>(0);
  env.obs.setup(false, 120.0);
  for (int q = 0; q < kPaths; q++) env.tx[q].enabled = false;
  env.tx[p].source = [record, next]() { return (*record)[(*next)++ % record->size()]; };
  traffic(env, p);
}

// One basis function (term 0, power 0) and the starting vector of the
// path, written in an engine reset. Returns the first clock of slot 0.
int64_t engine_epoch(HldEnv& env, const EngineSet& s, const std::function<void()>& in_reset = nullptr) {
  const int p = s.path;
  env.wr_ok(HLD_CTRL, HLD_CTRL_ENGINE_RESET);
  env.wr_ok(HLD_ENG_SLOT_LEN, s.slot_len);
  env.wr_ok(HLD_ENG_SETTLE, s.settle);
  env.wr_ok(HLD_ENG_NUM_BASIS, 1);
  env.wr_ok(HLD_ENG_BASIS(0), 0);
  env.wr_ok(HLD_ENG_TERM_CFG(0), 0);
  env.wr_ok(HLD_ENG_FAULT_LIMIT, 0);
  env.wr_ok(HLD_JOB_PERIOD(p), s.period);
  env.wr_ok(HLD_JOB_DEADLINE(p), s.deadline);
  env.wr_ok(HLD_JOB_PHASE(p), s.phase);
  env.wr_ok(HLD_GAIN_REF(p), 0x8000);
  env.wr_ok(HLD_COEF_STORE(p, 0), uint32_t(s.start.i) & 0xFFFFFF);
  env.wr_ok(HLD_COEF_STORE(p, 0) + 4, uint32_t(s.start.q) & 0xFFFFFF);
  if (in_reset) in_reset();
  for (int q = 0; q < kPaths; q++) env.wr_ok(HLD_MODE(q), q == p ? s.mode : HLD_MODE_OFF);
  auto release = env.post_write(HLD_CTRL, 0);
  env.wait(release);
  env.check(release->resp == HLD_RESP_OKAY, "engine reset release answered " + response_name(release->resp));
  return release->perform + 1;
}

// table of a starting vector c with one basis function at power 0, which
// section 6.5 converts to c in every entry of term 0
Table start_table(const HldIq& c) {
  Table t;
  t.base = c;
  t.entry = c;
  return t;
}

uint32_t mode_of(uint32_t status) { return (status >> HLD_PATH_STATUS_MODE_SHIFT) & 3; }

std::string mode_name(uint32_t mode) {
  static const char* const names[] = {"OFF", "MONITOR", "ADAPT", "OFF"};
  return names[mode & 3];
}

// JOB_STATUS outcome of path p, compared with the model by the scoreboard
void check_outcome(HldEnv& env, int p, int outcome, const std::string& tag) {
  uint32_t status = env.rd(HLD_JOB_STATUS(p));
  env.check(int(status & 0xF) == outcome, tag + ": JOB_STATUS " + hld_hex(status) + ", outcome " + num(outcome) +
                                              " expected");
}

// ============================================================================
// Writes and path resets around the hand-over of a held request
// ============================================================================
// Path 0 is in MONITOR with a job in every slot of 17,000 clocks. Every
// observed beat is valid and the path advances in every clock, so the
// capture ends in clock e = 6 + ENG_SETTLE + ENG_OBS_OFFSET + 2047 and a
// SWAP_REQ held since clock 400 is handed over in clock h = e + 7. It acts
// as a request performed in h, so the swap is armed from h + 1. A
// boundary rule written ahead places the swap beat in clock h + 60.
// DPD_TERM_CFG[7] or DPD_LUT is written in a clock from h - 2 to h + 3, or
// a path reset begins there and ends in clock h + 40, after which the swap
// takes the beat of the 30th advance.
enum HandKind { kHandTerm, kHandLut, kHandReset };

void test_eng_handover_write(HldEnv& env) {
  if (!engine_ready(env)) return;
  const int p = 0;
  const int entry = kEngineEntry;
  EngineSet s;
  s.path = p;
  s.slot_len = 17000;
  s.settle = 16;
  s.mode = HLD_MODE_MONITOR;
  s.period = 1;
  drive_multitone(env, p);
  env.run(300);

  Banks banks;
  std::vector<Window> windows;
  load_both(env, p, &banks, &windows, entry, Table(), Table());
  const int64_t slot0 = engine_epoch(env, s);
  auto slot_start = [&](int t) { return slot0 + int64_t(t) * int64_t(s.slot_len); };
  const int64_t e = kSelectClock + int64_t(s.settle) + kObsOffset + kWindowBeats - 1;
  const int64_t h = e + kHandOver;
  const int64_t reset_end = h + 40;
  const uint32_t reset_offset = 30;

  int t = 1, k = 200, accepted = 0, refused = 0;
  for (HandKind kind : {kHandTerm, kHandLut, kHandReset}) {
    for (int64_t d = -2; d <= 3; d++) {
      const std::string what = kind == kHandTerm ? "DPD_TERM_CFG[7] write" : kind == kHandLut ? "DPD_LUT write" : "path reset";
      const std::string tag = what + " in hand-over clock " + (d < 0 ? "" : "+") + num(d) + ", slot " + num(t);
      const int64_t base = slot_start(t);
      k++;
      if (t > 1) {
        if (base + 30 > env.now()) env.run(base + 30 - env.now());
        check_outcome(env, p, kHldOutCommitted, "MONITOR job of slot " + num(t - 1));
      }

      // old values in the inactive bank, the I part of the new entry staged
      if (base + 100 > env.now()) env.run(base + 100 - env.now());
      Table& going = banks.table[banks.inactive()];
      going.marker = marker_of(k);
      going.entry = entry_of(k, false);
      env.wr_ok(HLD_DPD_TERM_CFG(p, 7), going.marker);
      env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(going.entry.i) & 0x3FFFF);
      env.wr_ok(HLD_DPD_LUT(p, 0, entry), uint32_t(going.entry.q) & 0x3FFFF);
      const uint32_t marker = going.marker ^ 0x1E;
      const HldIq fresh = entry_of(k, true);
      env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(fresh.i) & 0x3FFFF);
      settle(env);
      Stamp st = stamp(env, p);

      // held request and the boundary rule
      write_okay_at(env, HLD_SWAP_REQ(p), 1, base + 400, tag);
      if (kind == kHandReset) {
        write_okay_at(env, HLD_BOUNDARY_PERIOD(p), 500, base + h - 600, tag);
        write_okay_at(env, HLD_BOUNDARY_OFFSET(p), reset_offset, base + h - 441, tag);
      } else {
        write_okay_at(env, HLD_BOUNDARY_OFFSET(p), 0, base + h - 600, tag);
        write_okay_at(env, HLD_BOUNDARY_PERIOD(p), 500, base + h - 441, tag);
      }
      uint32_t early = read_at(env, HLD_PATH_STATUS(p), base + h - 100, tag);
      env.check(!(early & HLD_PATH_STATUS_SWAP_ARMED) && !(early & HLD_PATH_STATUS_DPD_WRITE_BLOCKED),
                tag + ": PATH_STATUS " + hld_hex(early) + " before the hand-over, the request held and not armed expected");

      int64_t beat = base + h + 60;
      uint32_t wanted_index = 0;
      if (kind == kHandReset) {
        write_okay_at(env, HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET, base + h + d - 1, tag);
        uint32_t status = read_at(env, HLD_PATH_STATUS(p), base + h + 20, tag);
        env.check((status & HLD_PATH_STATUS_RESET_ACTIVE) && (status & HLD_PATH_STATUS_SWAP_ARMED) &&
                      int((status & HLD_PATH_STATUS_DPD_BANK) != 0) == banks.active,
                  tag + ": PATH_STATUS " + hld_hex(status) + " in the reset, the swap armed and not taken expected");
        write_okay_at(env, HLD_PATH_CTRL(p), 0, base + reset_end, tag);
        beat = base + reset_end + 1 + reset_offset;
        wanted_index = reset_offset - HLD_DPD_INDEX_OFFSET;
      } else {
        const bool lut = kind == kHandLut;
        auto op = write_at(env, lut ? HLD_DPD_LUT(p, 0, entry) : HLD_DPD_TERM_CFG(p, 7),
                           lut ? uint32_t(fresh.q) & 0x3FFFF : marker, base + h + d, tag);
        bool refuse = d >= 1;
        uint32_t wanted = refuse ? HLD_RESP_SLVERR : HLD_RESP_OKAY;
        env.check(op->resp == wanted, tag + ": answered " + response_name(op->resp) + ", " + response_name(wanted) +
                                          " expected");
        (refuse ? refused : accepted)++;
        if (!refuse) {
          if (lut) going.entry = fresh;
          else going.marker = marker;
        }
        uint32_t seen = read_at(env, HLD_DPD_TERM_CFG(p, 7), base + h + 20, tag);
        env.check(seen == going.marker, tag + ": DPD_TERM_CFG[7] reads " + hld_hex(seen) + " before the swap beat, " +
                                            hld_hex(going.marker) + " expected");
        wanted_index = beat_index(st, beat);
      }
      banks.active ^= 1;
      open_window(&windows, tag + ", after the swap beat", beat, true, banks.table[banks.active], true);

      uint32_t swap_index = read_at(env, HLD_SWAP_INDEX(p), base + h + 600, tag);
      env.check(swap_index == wanted_index, tag + ": SWAP_INDEX " + num(swap_index) + ", " + num(wanted_index) + " expected");
      uint32_t status = read_at(env, HLD_PATH_STATUS(p), base + h + 603, tag);
      env.check(!(status & HLD_PATH_STATUS_SWAP_ARMED) && (status & HLD_PATH_STATUS_DPD_VALID) &&
                    int((status & HLD_PATH_STATUS_DPD_BANK) != 0) == banks.active,
                tag + ": PATH_STATUS " + hld_hex(status) + " after the swap beat, bank " + num(banks.active) + " expected");
      t++;
    }
  }
  if (slot_start(t) + 30 > env.now()) env.run(slot_start(t) + 30 - env.now());
  check_outcome(env, p, kHldOutCommitted, "MONITOR job of slot " + num(t - 1));
  env.note("writes around the hand-over accepted " + num(accepted) + ", refused " + num(refused));
  stop_traffic(env);
  check_lane0(env, p, entry, windows);
}

// ============================================================================
// Writes in the clock of a change into or out of ADAPT
// ============================================================================
// Path 0 alone, slots of 5,000 clocks. Entering: OFF in the engine reset,
// MODE = ADAPT written in slot 0, so the change is made in clock 1 of slot
// 1. The phase of 5 releases no job before the path is back in OFF from
// clock 1 of slot 2, because the starting-vector load would overwrite the
// whole inactive bank. Leaving: ADAPT from the engine reset, the starting
// vector loaded in slot 1 and swapped in at the start of slot 2, MODE
// written in slot 2, so the change is made in clock 1 of slot 3.
// DPD_TERM_CFG[7] or DPD_LUT is written in clock 0, 1 or 2 of the slot of
// the change, and a write in clock 1 is judged by the new mode. Back in
// OFF or MONITOR a software swap puts the written bank on air.
struct ModeCase {
  uint32_t from;
  uint32_t to;
  bool lut;
  int64_t clock;
};

void test_eng_mode_bank_write(HldEnv& env) {
  if (!engine_ready(env)) return;
  const int p = 0;
  const int entry = kEngineEntry;
  drive_multitone(env, p);
  env.run(300);
  Banks banks;
  std::vector<Window> windows;
  load_both(env, p, &banks, &windows, entry, Table(), Table());

  std::vector<ModeCase> cases;
  for (bool lut : {false, true})
    for (int64_t c = 0; c <= 2; c++) cases.push_back({HLD_MODE_OFF, HLD_MODE_ADAPT, lut, c});
  for (uint32_t to : {HLD_MODE_OFF, HLD_MODE_MONITOR})
    for (bool lut : {false, true})
      for (int64_t c = 0; c <= 2; c++) cases.push_back({HLD_MODE_ADAPT, to, lut, c});

  int k = 300, accepted = 0, refused = 0;
  for (const ModeCase& c : cases) {
    k++;
    const std::string tag = std::string(c.lut ? "DPD_LUT" : "DPD_TERM_CFG[7]") + " write in clock " + num(c.clock) +
                            " of the change from " + mode_name(c.from) + " to " + mode_name(c.to);
    const bool entering = c.to == HLD_MODE_ADAPT;
    EngineSet s;
    s.path = p;
    s.mode = c.from;
    s.phase = entering ? 5 : 0;
    s.start = HldIq{60000 - 700 * (k % 20), 2000 + 300 * (k % 20)};
    const uint32_t marker_new = marker_of(k) ^ 0x1E;
    const HldIq fresh = entry_of(k, true);

    // entering: old values written in the inactive bank while software owns it
    const int64_t slot0 = engine_epoch(env, s, [&]() {
      if (!entering) return;
      Table& going = banks.table[banks.inactive()];
      going.marker = marker_of(k);
      going.entry = entry_of(k, false);
      env.wr_ok(HLD_DPD_TERM_CFG(p, 7), going.marker);
      env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(going.entry.i) & 0x3FFFF);
      env.wr_ok(HLD_DPD_LUT(p, 0, entry), uint32_t(going.entry.q) & 0x3FFFF);
    });
    auto slot_start = [&](int t) { return slot0 + int64_t(t) * int64_t(s.slot_len); };

    // leaving: the starting vector goes on air at the start of slot 2
    int change = 1;
    if (!entering) {
      change = 3;
      skip_window(&windows, tag + ", starting-vector swap", slot_start(2));
      banks.table[banks.inactive()] = start_table(s.start);
      banks.active ^= 1;
      open_window(&windows, tag + ", starting vector", slot_start(2) + 3, true, banks.table[banks.active], true);
    }
    write_okay_at(env, HLD_MODE(p), c.to, slot_start(change - 1) + 500, tag);
    env.wr_ok(HLD_DPD_LUT_STAGE(p), uint32_t(fresh.i) & 0x3FFFF);

    // judged by the old mode in clock 0 and by the new one from clock 1
    const int64_t at = slot_start(change) + c.clock;
    auto op = write_at(env, c.lut ? HLD_DPD_LUT(p, 0, entry) : HLD_DPD_TERM_CFG(p, 7),
                       c.lut ? uint32_t(fresh.q) & 0x3FFFF : marker_new, at, tag);
    const bool owned = c.clock == 0 ? c.from == HLD_MODE_ADAPT : c.to == HLD_MODE_ADAPT;
    const uint32_t wanted = owned ? HLD_RESP_SLVERR : HLD_RESP_OKAY;
    env.check(op->resp == wanted, tag + ": answered " + response_name(op->resp) + ", " + response_name(wanted) + " expected");
    (owned ? refused : accepted)++;
    Table& target = banks.table[banks.inactive()];
    if (!owned) {
      if (c.lut) target.entry = fresh;
      else target.marker = marker_new;
    }
    uint32_t status = read_at(env, HLD_PATH_STATUS(p), slot_start(change) + 100, tag);
    env.check(mode_of(status) == c.to, tag + ": PATH_STATUS " + hld_hex(status) + ", MODE " + mode_name(c.to) + " expected");
    uint32_t seen = read_at(env, HLD_DPD_TERM_CFG(p, 7), slot_start(change) + 200, tag);
    env.check(seen == target.marker, tag + ": DPD_TERM_CFG[7] reads " + hld_hex(seen) + ", " + hld_hex(target.marker) +
                                         " expected");

    // back to OFF with no job, then software owns the bank again
    int owned_slot = change;
    if (entering) {
      write_okay_at(env, HLD_MODE(p), HLD_MODE_OFF, slot_start(1) + 500, tag);
      owned_slot = 2;
      status = read_at(env, HLD_PATH_STATUS(p), slot_start(2) + 100, tag);
      env.check(mode_of(status) == HLD_MODE_OFF,
                tag + ": PATH_STATUS " + hld_hex(status) + " in slot 2, MODE OFF expected");
    }
    write_okay_at(env, HLD_SWAP_REQ(p), 1, slot_start(owned_slot) + 300, tag);
    banks.active ^= 1;
    open_window(&windows, tag + ", written bank", slot_start(owned_slot) + 301, true, banks.table[banks.active], true);
    env.run(200);
    if (!entering) check_outcome(env, p, kHldOutCommitted, tag + ", starting-vector job");
    status = env.rd(HLD_PATH_STATUS(p));
    env.check(!(status & HLD_PATH_STATUS_SWAP_ARMED) && (status & HLD_PATH_STATUS_DPD_VALID) &&
                  int((status & HLD_PATH_STATUS_DPD_BANK) != 0) == banks.active,
              tag + ": PATH_STATUS " + hld_hex(status) + " at the end, bank " + num(banks.active) + " expected");
    env.run(1500);
  }
  env.note("writes in the slot of a mode change accepted " + num(accepted) + ", refused " + num(refused));
  stop_traffic(env);
  check_lane0(env, p, entry, windows);
}

// ============================================================================
// Path reset around the arming clock of an engine swap
// ============================================================================
// Path 0 alone in ADAPT, slots of 5,000 clocks. Each engine reset starts
// an epoch whose starting vector is loaded in slot 1, and step 1 arms its
// swap in clock a, clock 0 of slot 2. BOUNDARY_OFFSET is 37 and a
// BOUNDARY_PERIOD of 1,000 written in clock a - 500 leaves no boundary
// near a. A path reset begins in a clock from a - 2 to a + 2 and ends in
// clock a + 100, or begins in clock a - 60 and ends in a clock from a - 2
// to a + 2. The swap stays armed and takes the beat of the 37th advance
// after the reset, and the job completes there.
struct ArmReset {
  bool begins;
  int64_t offset;
};

void test_eng_arm_path_reset(HldEnv& env) {
  if (!engine_ready(env)) return;
  const int p = 0;
  const int entry = kEngineEntry;
  const uint32_t offset = 37;
  drive_multitone(env, p);
  env.run(300);
  env.wr_ok(HLD_BOUNDARY_OFFSET(p), offset);
  Banks banks;
  std::vector<Window> windows;
  open_window(&windows, "before the first swap", 0, false, Table(), false);

  std::vector<ArmReset> cases;
  for (bool begins : {true, false})
    for (int64_t d = -2; d <= 2; d++) cases.push_back({begins, d});

  int k = 400;
  for (const ArmReset& c : cases) {
    k++;
    const std::string tag = std::string("path reset ") + (c.begins ? "beginning" : "ending") + " " + num(c.offset) +
                            " clocks from the arming clock";
    EngineSet s;
    s.path = p;
    s.mode = HLD_MODE_ADAPT;
    s.start = HldIq{58000 + 900 * (k % 20), -4000 + 500 * (k % 20)};
    const int64_t slot0 = engine_epoch(env, s);
    const int64_t a = slot0 + 2 * int64_t(s.slot_len);
    const uint32_t completes = env.rd(HLD_COMPLETE_COUNT(p));
    const uint32_t misses = env.rd(HLD_MISS_COUNT(p));

    write_okay_at(env, HLD_BOUNDARY_PERIOD(p), 1000, a - 500, tag);
    int64_t release = 0;
    if (c.begins) {
      write_okay_at(env, HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET, a + c.offset - 1, tag);
      uint32_t status = read_at(env, HLD_PATH_STATUS(p), a + 50, tag);
      env.check((status & HLD_PATH_STATUS_RESET_ACTIVE) && (status & HLD_PATH_STATUS_SWAP_ARMED) &&
                    (status & HLD_PATH_STATUS_DPD_WRITE_BLOCKED) && mode_of(status) == HLD_MODE_ADAPT,
                tag + ": PATH_STATUS " + hld_hex(status) + " in the reset, the swap armed in ADAPT expected");
      release = a + 100;
    } else {
      write_okay_at(env, HLD_PATH_CTRL(p), HLD_PATH_CTRL_RESET, a - 61, tag);
      release = a + c.offset;
    }
    write_okay_at(env, HLD_PATH_CTRL(p), 0, release, tag);
    const int64_t beat = release + 1 + offset;
    uint32_t status = read_at(env, HLD_PATH_STATUS(p), std::max(release, a) + 20, tag);
    env.check(!(status & HLD_PATH_STATUS_RESET_ACTIVE) && (status & HLD_PATH_STATUS_SWAP_ARMED),
              tag + ": PATH_STATUS " + hld_hex(status) + " after the reset, the swap still armed expected");
    uint32_t loaded = read_at(env, HLD_DPD_TERM_CFG(p, 0), std::max(release, a) + 23, tag);
    env.check(loaded == HLD_TERM_CFG(1, 0, 0), tag + ": DPD_TERM_CFG[0] of the armed bank reads " + hld_hex(loaded) +
                                                   ", the loaded " + hld_hex(HLD_TERM_CFG(1, 0, 0)) + " expected");

    banks.table[banks.inactive()] = start_table(s.start);
    banks.active ^= 1;
    open_window(&windows, tag + ", starting vector", beat, true, banks.table[banks.active], true);

    status = read_at(env, HLD_PATH_STATUS(p), beat + 100, tag);
    env.check(!(status & HLD_PATH_STATUS_SWAP_ARMED) && (status & HLD_PATH_STATUS_DPD_VALID) &&
                  int((status & HLD_PATH_STATUS_DPD_BANK) != 0) == banks.active,
              tag + ": PATH_STATUS " + hld_hex(status) + " after the swap beat, bank " + num(banks.active) + " expected");
    uint32_t swap_index = env.rd(HLD_SWAP_INDEX(p));
    const uint32_t wanted = offset - HLD_DPD_INDEX_OFFSET;
    env.check(swap_index == wanted, tag + ": SWAP_INDEX " + hld_hex(swap_index) + ", the 37th advance after the reset " +
                                        hld_hex(wanted) + " expected");

    // the job completes at the beat, inside its deadline
    env.run(slot0 + 3 * int64_t(s.slot_len) + 300 - env.now());
    check_outcome(env, p, kHldOutCommitted, tag);
    uint32_t now_completes = env.rd(HLD_COMPLETE_COUNT(p)), now_misses = env.rd(HLD_MISS_COUNT(p));
    env.check(now_completes == completes + 1 && now_misses == misses,
              tag + ": COMPLETE_COUNT " + num(now_completes) + " and MISS_COUNT " + num(now_misses) + " after " +
                  num(completes) + " and " + num(misses));
  }
  stop_traffic(env);
  check_lane0(env, p, entry, windows);
}
}  // namespace

// ============================================================================
// Test list
// ============================================================================
void hld_add_bank_edge_tests(std::vector<HldTestInfo>* list) {
  const std::vector<HldTestInfo> tests = {
      {"swap_write_edge",   test_swap_write_edge,   false, true, {1, 2}, 100000},
      {"swap_drain_stall",  test_swap_drain_stall,  false, true, {1, 2}, 100000},
      {"reset_backpressure", test_reset_backpressure, false, true, {1, 2}, 100000},
      {"eng_handover_write", test_eng_handover_write, true, false, {1}, 500000},
      {"eng_mode_bank_write", test_eng_mode_bank_write, true, false, {1}, 500000},
      {"eng_arm_path_reset", test_eng_arm_path_reset, true, false, {1}, 300000},
  };
  list->insert(list->end(), tests.begin(), tests.end());
}
