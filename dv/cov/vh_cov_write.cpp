// Coverage file of a test that stops with $fatal, which skips the write at the normal end
#include "verilated.h"
#include "verilated_cov.h"

extern "C" void vh_cov_write() {
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write();
#endif
}
