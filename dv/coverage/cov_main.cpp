#include "verilated.h"
#include "verilated_cov.h"
#include "Vtb_bgm_top.h"

#include <memory>

// A failed assertion or $fatal leaves through std::exit in vl_fatal, past the write at the end of
// main, so the data is written from the exit callback instead.
static void write_on_fatal(void* context) {
    static_cast<VerilatedContext*>(context)->coveragep()->write();
}

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<Vtb_bgm_top> topp{new Vtb_bgm_top{contextp.get(), ""}};
    Verilated::addExitCb(write_on_fatal, contextp.get());

    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    topp->final();
    Verilated::removeExitCb(write_on_fatal, contextp.get());
    contextp->coveragep()->write();
    return 0;
}
