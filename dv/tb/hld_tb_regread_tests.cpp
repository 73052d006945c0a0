// ============================================================================
// hld_tb_regread_tests.cpp : read-back of every engine register word
// ============================================================================

#include <string>
#include <vector>

#include "hld_tb_tests.h"

namespace {

const int kPaths = 4;
const uint32_t kGlobalPage = 0x0100;
const uint32_t kPathPageEnd = 0x0300;
const uint32_t kDefaultSlotLen = 180000;
const uint32_t kShortSlotLen = 100;

// status words may lag their state by this many clocks
const int64_t kStatusLag = 3;

std::string num(int64_t v) { return std::to_string(v); }

uint32_t sext(uint32_t value, int bits) { return uint32_t(int32_t(value << (32 - bits)) >> (32 - bits)); }

std::string response_name(uint32_t resp) {
  return resp == HLD_RESP_OKAY ? "OKAY" : resp == HLD_RESP_SLVERR ? "SLVERR" : num(resp);
}

// ============================================================================
// Register map of the engine pages
// ============================================================================
enum Access { kRw, kRo, kRc, kWo, kUnmapped, kSlotIndex };

struct Word {
  uint32_t addr = 0;
  std::string name;
  Access access = kUnmapped;
  uint32_t reset = 0;
  uint32_t mask = 0;
  int sign_bits = 0;
  uint32_t pass_a = 0;
  uint32_t pass_b = 0;
  uint32_t value = 0;
};

// Field values of the two write passes. Each field bit takes both values,
// and a field with a stated range gets a pair that stays inside it.
struct GlobalField {
  uint32_t offset;
  const char* name;
  uint32_t reset;
  uint32_t mask;
  int sign_bits;
  uint32_t pass_a;
  uint32_t pass_b;
};

const GlobalField kGlobalFields[] = {
    {0x00, "ENG_SLOT_LEN",      180000, 0xFFFFF, 0,  0x5A5A5, 0xA5A5A},
    {0x04, "ENG_SETTLE",        256,    0xFFF,   0,  0x7FF,   0x800},
    {0x08, "ENG_OBS_OFFSET",    64,     0xFFF,   0,  0x800,   0x7FF},
    {0x0C, "ENG_NUM_BASIS",     0,      0x3F,    0,  0x1F,    0x20},
    {0x10, "ENG_MU",            0x8000, 0xFFFF,  0,  0xA5C3,  0x5A3C},
    {0x14, "ENG_LAMBDA",        0,      0xFFFF,  0,  0x3C5A,  0xC3A5},
    {0x18, "ENG_FAULT_LIMIT",   4,      0xFF,    0,  0xB7,    0x48},
    {0x1C, "ENG_NMSE_MARGIN",   0x300,  0xFFFF,  0,  0x5E21,  0xA1DE},
    {0x20, "ENG_NMSE_CEILING",  0xF600, 0xFFFF,  16, 0x9D47,  0x62B8},
    {0x24, "ENG_OBS_POWER_MIN", 0x100,  0xFFFF,  0,  0xC1E9,  0x3E16},
    {0x28, "ENG_SAT_LIMIT",     8,      0x3FF,   0,  0x2D6,   0x129},
    {0x2C, "ENG_CORR_MIN",      0x4000, 0xFFFF,  0,  0x71B3,  0x8E4C},
    {0x30, "ENG_TX_POWER_MIN",  0x40,   0xFFFF,  0,  0x0E8D,  0xF172},
};

// A field that changes with the word index, complemented in the second pass
void set_passes(Word* w, uint32_t field) {
  uint32_t lsb = w->mask & (~w->mask + 1);
  uint32_t width_mask = w->mask / lsb;
  w->pass_a = (field & width_mask) * lsb;
  w->pass_b = (~field & width_mask) * lsb;
}

std::vector<Word> engine_words() {
  std::vector<Word> words;
  for (uint32_t addr = kGlobalPage; addr < kPathPageEnd; addr += 4) {
    Word w;
    w.addr = addr;
    w.name = "unmapped";
    words.push_back(w);
  }
  auto at = [&](uint32_t addr) -> Word& { return words[(addr - kGlobalPage) / 4]; };

  // global words
  for (const GlobalField& f : kGlobalFields) {
    Word& w = at(HLD_ENG_SLOT_LEN + f.offset);
    w.name = f.name;
    w.access = kRw;
    w.reset = f.sign_bits ? sext(f.reset, f.sign_bits) : f.reset;
    w.mask = f.mask;
    w.sign_bits = f.sign_bits;
    w.pass_a = f.pass_a;
    w.pass_b = f.pass_b;
  }
  at(HLD_ENG_STATUS).name = "ENG_STATUS";
  at(HLD_ENG_STATUS).access = kRo;
  at(HLD_ENG_SLOT_INDEX).name = "ENG_SLOT_INDEX";
  at(HLD_ENG_SLOT_INDEX).access = kSlotIndex;

  // term and basis configuration
  for (uint32_t t = 0; t < HLD_DPD_NUM_TERMS; t++) {
    Word& w = at(HLD_ENG_TERM_CFG(t));
    w.name = "ENG_TERM_CFG[" + num(t) + "]";
    w.access = kRw;
    w.mask = 0x1E;
    set_passes(&w, 11 * (t + 1));
  }
  for (uint32_t j = 0; j < HLD_MAX_BASIS; j++) {
    Word& w = at(HLD_ENG_BASIS(j));
    w.name = "ENG_BASIS[" + num(j) + "]";
    w.access = kRw;
    w.mask = 0x3F;
    set_passes(&w, 37 * (j + 1));
  }

  // path words, MODE written in a step of its own
  for (uint32_t p = 0; p < kPaths; p++) {
    std::string path = "[" + num(p) + "]";
    struct PathField {
      uint32_t addr;
      const char* name;
      Access access;
      uint32_t reset;
      uint32_t mask;
    };
    const PathField fields[] = {
        {HLD_MODE(p),             "MODE",             kRw, 0,    0x3},
        {HLD_JOB_PERIOD(p),       "JOB_PERIOD",       kRw, 4,    0xFF},
        {HLD_JOB_DEADLINE(p),     "JOB_DEADLINE",     kRw, 4,    0xFF},
        {HLD_JOB_PHASE(p),        "JOB_PHASE",        kRw, p,    0xFF},
        {HLD_JOB_STATUS(p),       "JOB_STATUS",       kRo, 0,    0},
        {HLD_FAULT_COUNT(p),      "FAULT_COUNT",      kRc, 0,    0},
        {HLD_MISS_COUNT(p),       "MISS_COUNT",       kRc, 0,    0},
        {HLD_MIN_SLACK(p),        "MIN_SLACK",        kRo, 0x7F, 0},
        {HLD_LAST_NMSE(p),        "LAST_NMSE",        kRo, 0,    0},
        {HLD_CAPTURE_INDEX(p),    "CAPTURE_INDEX",    kRo, 0,    0},
        {HLD_QUARANTINE_CLEAR(p), "QUARANTINE_CLEAR", kWo, 0,    0},
        {HLD_GAIN_REF(p),         "GAIN_REF",         kRw, 0x8000, 0xFFFF},
        {HLD_COMPLETE_COUNT(p),   "COMPLETE_COUNT",   kRc, 0,    0},
        {HLD_ENG_DELAY(p),        "ENG_DELAY",        kRo, 0,    0},
    };
    for (const PathField& f : fields) {
      Word& w = at(f.addr);
      w.name = f.name + path;
      w.access = f.access;
      w.reset = f.reset;
      w.mask = f.mask;
    }
    set_passes(&at(HLD_JOB_PERIOD(p)), 0x5B * (p + 1));
    set_passes(&at(HLD_JOB_DEADLINE(p)), 0x5B * (p + 5));
    set_passes(&at(HLD_JOB_PHASE(p)), 0x5B * (p + 9));
    set_passes(&at(HLD_GAIN_REF(p)), 0x9E37 * (p + 1));
  }

  for (Word& w : words) w.value = w.reset;
  return words;
}

bool written_in_passes(const Word& w) {
  return w.access == kRw && (w.addr < HLD_ENG_PATH_BASE(0) || (w.addr & 0x3F) != 0);
}

uint32_t read_value(const Word& w, uint32_t field) {
  uint32_t v = field & w.mask;
  return w.sign_bits ? sext(v, w.sign_bits) : v;
}

// ============================================================================
// Checks
// ============================================================================
struct Pages {
  HldEnv& env;
  std::vector<Word> words = engine_words();
  int reads = 0;
  int writes = 0;
  int wrong = 0;

  // slot 0 starts in clock slot_start, all slots of slot_len clocks
  int64_t slot_start = 0;
  uint32_t slot_len = kDefaultSlotLen;
  bool engine_reset = false;

  explicit Pages(HldEnv& e) : env(e) {}

  uint32_t slot_index(int64_t clock) const {
    if (engine_reset || clock < slot_start) return 0;
    return uint32_t((clock - slot_start) / slot_len);
  }

  // every word of both pages, at its address plus the byte offset given
  void read_all(const std::string& step, bool byte_offsets = false) {
    int index = 0;
    for (const Word& w : words) {
      uint32_t addr = w.addr + (byte_offsets ? uint32_t(1 + index++ % 3) : 0);
      auto op = env.post_read(addr);
      env.wait(op);
      reads++;
      std::string where = step + ": " + w.name + " at " + hld_hex(addr);
      if (!env.check(op->state == HldAxiOp::DONE, where + " read not answered")) {
        wrong++;
        continue;
      }
      if (w.access == kUnmapped) {
        if (!env.check(op->resp == HLD_RESP_SLVERR, where + " answered " + response_name(op->resp) + ", expected SLVERR"))
          wrong++;
        continue;
      }

      // the slot index may still show the state of up to three clocks before the sample
      int64_t sampled = op->ar_hs + 1;
      uint32_t want = w.value, other = w.value;
      if (w.access == kSlotIndex) {
        want = slot_index(sampled);
        other = slot_index(sampled - kStatusLag);
      }
      bool ok = op->resp == HLD_RESP_OKAY && (op->rdata == want || op->rdata == other);
      if (!env.check(ok, where + " reads " + hld_hex(op->rdata) + " (" + response_name(op->resp) + "), expected " +
                             hld_hex(want) + (other != want ? " or " + hld_hex(other) : "")))
        wrong++;
    }
  }

  void write_word(Word& w, uint32_t addr, uint32_t data, uint32_t field, const std::string& step) {
    uint32_t resp = env.write(addr, data);
    writes++;
    uint32_t want = w.access == kRw || w.access == kRc || w.access == kWo ? HLD_RESP_OKAY : HLD_RESP_SLVERR;
    if (!env.check(resp == want, step + ": write of " + hld_hex(data) + " to " + w.name + " at " + hld_hex(addr) +
                                     " answered " + response_name(resp) + ", expected " + response_name(want)))
      wrong++;
    if (resp == HLD_RESP_OKAY && w.access == kRw) w.value = read_value(w, field);
  }

  // Every RW word but MODE gets its field with the reserved bits set, RC and
  // WO words are written, RO and unmapped words get a refused write.
  void write_pass(bool second, const std::string& step) {
    int index = 0;
    for (Word& w : words) {
      uint32_t byte = second ? uint32_t(1 + index++ % 3) : 0;
      if (written_in_passes(w)) {
        uint32_t field = second ? w.pass_b : w.pass_a;
        uint32_t reserved = ~w.mask & (second ? 0x5A5A5A5Au : 0xFFFFFFFFu);
        write_word(w, w.addr + byte, field | reserved, field, step);
      } else if (w.access == kRc || w.access == kUnmapped || w.access == kRo || w.access == kSlotIndex) {
        write_word(w, w.addr + byte, second ? 0x5A5A5A5Au : 0xFFFFFFFFu, 0, step);
      } else if (w.access == kWo) {
        write_word(w, w.addr + byte, second ? 0xFFFFFFFEu : 0xFFFFFFFFu, 0, step);
      }
    }
  }

  void engine_reset_write(uint32_t value, const std::string& step) {
    auto op = env.post_write(HLD_CTRL, value);
    env.wait(op);
    env.check(op->resp == HLD_RESP_OKAY, step + ": CTRL write answered " + response_name(op->resp));
    engine_reset = value != 0;
    if (!engine_reset) slot_start = op->perform + 1;
  }
};

// ============================================================================
// Test
// ============================================================================
void test_eng_regs_read_all(HldEnv& env) {
  env.axi_timing.max_delay = 2;
  env.axi_timing.bready = 0.7;
  env.axi_timing.rready = 0.7;
  Pages pages(env);

  // reset values and the two write passes
  pages.read_all("after rst_n");
  pages.write_pass(false, "first pass");
  pages.read_all("first pass");
  pages.write_pass(true, "second pass");
  pages.read_all("second pass");
  env.check(env.now() < kDefaultSlotLen - 1000,
            "write passes ran to clock " + num(env.now()) + ", past the end of slot 0 that the reads assume");

  // slot index over short slots, from an engine reset
  for (Word& w : pages.words)
    if (w.addr == HLD_ENG_SLOT_LEN) pages.write_word(w, w.addr, kShortSlotLen, kShortSlotLen, "short slots");
  pages.engine_reset_write(HLD_CTRL_ENGINE_RESET, "short slots");
  env.run(10);
  pages.read_all("engine reset held");
  pages.engine_reset_write(0, "short slots");
  pages.slot_len = kShortSlotLen;
  for (int64_t offset : {0, 1, 2, 3, 4, 50, 99, 100, 101, 102, 103, 104, 250, 777}) {
    auto op = env.post_read(HLD_ENG_SLOT_INDEX, pages.slot_start + offset - 1, true);
    env.wait(op);
    int64_t sampled = op->ar_hs + 1;
    uint32_t want = pages.slot_index(sampled), other = pages.slot_index(sampled - kStatusLag);
    env.check(op->resp == HLD_RESP_OKAY && (op->rdata == want || op->rdata == other),
              "ENG_SLOT_INDEX sampled " + num(sampled - pages.slot_start) + " clocks after the engine reset reads " +
                  hld_hex(op->rdata) + ", expected " + hld_hex(want) + (other != want ? " or " + hld_hex(other) : ""));
  }
  pages.read_all("short slots");
  pages.read_all("short slots, byte offsets", true);

  // MODE of every path while the engine is held in reset, then OFF again
  const uint32_t modes[kPaths] = {HLD_MODE_MONITOR, HLD_MODE_ADAPT, HLD_MODE_ADAPT, HLD_MODE_MONITOR};
  pages.engine_reset_write(HLD_CTRL_ENGINE_RESET, "MODE");
  env.run(10);
  for (Word& w : pages.words)
    for (int p = 0; p < kPaths; p++)
      if (w.addr == HLD_MODE(p)) pages.write_word(w, w.addr, modes[p] | 0xFFFFFFFCu, modes[p], "MODE");
  pages.read_all("MODE written in the engine reset");
  for (Word& w : pages.words)
    for (int p = 0; p < kPaths; p++)
      if (w.addr == HLD_MODE(p)) pages.write_word(w, w.addr + 2, 0xFFFFFFFCu, HLD_MODE_OFF, "MODE");
  pages.read_all("MODE OFF in the engine reset");
  pages.engine_reset_write(0, "MODE");
  pages.read_all("after the engine reset");

  env.note("words read " + num(pages.reads) + ", written " + num(pages.writes) + ", wrong " + num(pages.wrong));
  for (int p = 0; p < kPaths; p++) {
    env.tx[p].enabled = false;
    env.dac[p].ready = 1.0;
  }
  env.run(HLD_LATENCY_CLOCKS + 200);
}

}  // namespace

void hld_add_regread_tests(std::vector<HldTestInfo>* list) {
  list->push_back({"eng_regs_read_all", test_eng_regs_read_all, true, true, {1}, 400000});
}
