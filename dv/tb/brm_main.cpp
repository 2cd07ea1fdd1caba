// Simulation loop of the instance and chip testbenches
#include "verilated.h"
#include "verilated_cov.h"

// The build names the model class, for example -DBRM_MODEL=Vtb_chip
#define BRM_STRING(x) #x
#define BRM_HEADER(x) BRM_STRING(x.h)
#include BRM_HEADER(BRM_MODEL)

int main(int argc, char** argv, char**) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<BRM_MODEL> topp{new BRM_MODEL{contextp.get(), ""}};

    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    // Write the coverage data before final(), not after it as the main of
    // --main does. final() deletes the models of the hierarchical blocks, and
    // their coverage counters go with them, so a later write reads freed memory.
#if VM_COVERAGE
    contextp->coveragep()->write();
#endif
    topp->final();
    contextp->statsPrintSummary();
    return 0;
}
