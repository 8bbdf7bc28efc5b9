// =============================================================================
// verilator_main.cpp  Simulation loop with its own initial-state seed
// =============================================================================

#include <cstdlib>
#include <memory>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#define SIM_STRING(x) #x
#define SIM_HEADER(x) SIM_STRING(x.h)
#include SIM_HEADER(SIM_TOP)

// The initial values are drawn while the model is constructed, and the
// testbench's $urandom stream is seeded on its first draw. +init_seed+N
// therefore holds the seed for the construction only, and the seed of
// +verilator+seed+ is put back before the first evaluation.
static int initSeed(VerilatedContext* contextp) {
    const std::string match = contextp->commandArgsPlusMatch("init_seed+");
    if (match.empty()) return 0;
    const int seed = std::atoi(match.c_str() + std::string("+init_seed+").size());
    if (seed <= 0) VL_FATAL_MT("COMMAND_LINE", 0, "", "+init_seed+ takes a positive integer");
    return seed;
}

// Called by the top-level testbench when its checks start. The units run from
// their power-up state until the reset reaches them through their reset
// registers, so the counts of those first cycles are dropped with the checks.
extern "C" void dgv_tb_coverage_restart() {
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->zero();
#endif
}

int main(int argc, char** argv, char**) {
    Verilated::debug(0);
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);

    // Construction from the initial-state seed
    const int stimulusSeed = contextp->randSeed();
    const int initialSeed = initSeed(contextp.get());
    if (initialSeed) contextp->randSeed(initialSeed);
    const std::unique_ptr<SIM_TOP> topp{new SIM_TOP{contextp.get(), ""}};
    if (initialSeed) contextp->randSeed(stimulusSeed);

    // Simulation until $finish
    while (VL_LIKELY(!contextp->gotFinish())) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }
    if (VL_LIKELY(!contextp->gotFinish())) {
        VL_DEBUG_IF(VL_PRINTF("+ Exiting without $finish; no events left\n"););
    }
    topp->final();

#if VM_COVERAGE
    contextp->coveragep()->write();
#endif
    contextp->statsPrintSummary();
    return 0;
}
