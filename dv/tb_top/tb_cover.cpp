// Coverage write on exit
#include "verilated.h"
#include "verilated_cov.h"

// Write the coverage data when the run ends through $fatal as well, because the generated main
// writes it only after a normal finish
static void tb_cover_write(void*) {
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif
}

extern "C" void tb_cover_write_on_exit() { Verilated::addExitCb(tb_cover_write, nullptr); }
