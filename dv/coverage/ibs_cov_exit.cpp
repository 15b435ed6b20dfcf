// Coverage dump on a failing run

#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>

// Replace Verilator's vl_fatal (built with -DVL_USER_FATAL) so that $fatal,
// $stop and failed assertions still write the coverage counters, which the
// generated main writes only after $finish.
void vl_fatal(const char* filename, int linenum, const char* hier, const char* msg) VL_MT_UNSAFE {
    (void)hier;
    VerilatedContext* const context = Verilated::threadContextp();
    context->gotError(true);
    context->gotFinish(true);
    if (filename && filename[0]) {
        VL_PRINTF("%%Error: %s:%d: %s\n", filename, linenum, msg);
    } else {
        VL_PRINTF("%%Error: %s\n", msg);
    }
    Verilated::runFlushCallbacks();
    context->coveragep()->write();
    VL_PRINTF("Aborting...\n");
    Verilated::runFlushCallbacks();
    Verilated::runExitCallbacks();
    std::exit(1);
}
