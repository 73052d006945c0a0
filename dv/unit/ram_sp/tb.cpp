// ============================================================================
// tb.cpp : single-port RAM wrapper testbench
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vhld_ram_sp.h"
#include "verilated.h"
#include "verilated_cov.h"

#ifndef TB_NAME
#define TB_NAME "ram_sp"
#endif

// ----------------------------------------------------------------------------
// Reference of the wrapper timing
// ----------------------------------------------------------------------------
static const int kDepth = 2048;
static const uint64_t kMask = (uint64_t(1) << 39) - 1;
static const int kClocks = 200000;

int main(int argc, char** argv) {
    std::unique_ptr<VerilatedContext> context(new VerilatedContext);
    context->commandArgs(argc, argv);
    std::unique_ptr<Vhld_ram_sp> dut(new Vhld_ram_sp(context.get()));
    std::mt19937_64 rng(0x52414D53);

    std::vector<uint64_t> mem(kDepth, 0);
    std::vector<bool> known(kDepth, false);
    uint64_t array = 0, out = 0;
    bool array_known = false, out_known = false;
    uint64_t passed = 0, failed = 0, reads = 0, writes = 0, holds = 0;

    std::printf(TB_NAME ": random accesses against a two-clock read reference\n");
    for (int clock = 0; clock < kClocks; clock++) {
        bool en = rng() % 3 != 0;
        bool wr = rng() % 2 == 0;
        // a small address range keeps reads of written words frequent
        int addr = (rng() % 4 == 0) ? int(rng() % kDepth) : int(rng() % 64);
        uint64_t data = rng() & kMask;

        dut->clk = 0;
        dut->en = en;
        dut->wr_en = wr;
        dut->addr = addr;
        dut->wr_data = data;
        dut->eval();
        if (out_known) {
            if (dut->rd_data == out) {
                passed++;
            } else {
                failed++;
                if (failed <= 10)
                    std::printf("FAIL clock %d: rd_data got 0x%llx expected 0x%llx\n", clock,
                                (unsigned long long)dut->rd_data, (unsigned long long)out);
            }
            if (!en) holds++;
        }
        dut->clk = 1;
        dut->eval();

        out = array;
        out_known = array_known;
        if (en && wr) {
            mem[addr] = data;
            known[addr] = true;
            writes++;
        } else if (en) {
            array = mem[addr];
            array_known = known[addr];
            reads++;
        }
    }

    std::printf(TB_NAME ": %llu reads, %llu writes, %llu idle clocks checked\n",
                (unsigned long long)reads, (unsigned long long)writes, (unsigned long long)holds);
    if (passed < 10000) {
        failed++;
        std::printf("FAIL coverage: fewer than 10000 checked clocks\n");
    }
    dut->final();
#if VM_COVERAGE
    context->coveragep()->write();
#endif
    std::printf(TB_NAME ": %llu passed, %llu failed\n", (unsigned long long)passed,
                (unsigned long long)failed);
    return failed == 0 ? 0 : 1;
}
