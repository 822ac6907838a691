// =============================================================================
// sf_cov_main.cpp : simulation loop that writes one coverage file per run
// =============================================================================

#include "verilated.h"

#include <cstdlib>
#include <memory>
#include <string>
#include <unistd.h>

// The model class is the one Verilator names from the top module. Its name
// comes from the simulator makefile as SF_COV_MODEL.
#define SF_COV_TEXT(x) #x
#define SF_COV_NAME(x) SF_COV_TEXT(x)
#define SF_COV_HEADER(x) SF_COV_TEXT(x.h)
#define SF_COV_INCLUDE(x) SF_COV_HEADER(x)
#include SF_COV_INCLUDE(SF_COV_MODEL)

int main(int argc, char** argv, char**) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);

    // Coverage file
    // Every run writes a file of its own under SF_COV_DIR, named by the model,
    // the test and the process, so that runs in parallel never share one.
    const char* dir = std::getenv("SF_COV_DIR");
    if (dir && *dir) {
        std::string test = contextp->commandArgsPlusMatch("test=");
        test = test.empty() ? "run" : test.substr(6);
        Verilated::mkdir(dir);
        contextp->coverageFilename(std::string(dir) + "/" + SF_COV_NAME(SF_COV_MODEL) + "." + test
                                   + "." + std::to_string(getpid()) + ".dat");
    }

    const std::unique_ptr<SF_COV_MODEL> topp{new SF_COV_MODEL{contextp.get(), ""}};

    // Simulate until $finish
    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    topp->final();
    contextp->coveragep()->write();
    contextp->statsPrintSummary();
    return 0;
}
