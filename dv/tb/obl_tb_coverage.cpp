// Coverage data of a run that leaves through libc exit

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void obl_tb_coverage_write() {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
}
