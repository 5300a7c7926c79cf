// Run status for the testbench

#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Bound checker failures count as errors; the run goes on past them under +verilator+error+limit
extern "C" int tb_rtx_errors() { return Verilated::threadContextp()->errorCount(); }

// End the run with the summary as the last line; write coverage first, since exit skips it
extern "C" void tb_rtx_exit(int code) {
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::fflush(stdout);
  std::exit(code);
}
