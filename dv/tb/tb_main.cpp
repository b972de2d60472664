#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <memory>

#include "Vtb.h"
#include "verilated.h"
#include "verilated_cov.h"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<Vtb> top{new Vtb{context.get(), ""}};

  // +SIM_LIMIT=<time> ends a run that is still going at that simulated time.
  // Every testbench has one free-running clock, so this is a cycle watchdog
  // in the units that the end-of-run line below prints.
  const char* limit_arg = context->commandArgsPlusMatch("SIM_LIMIT=");
  const uint64_t limit = limit_arg[0] ? std::strtoull(limit_arg + 11, nullptr, 10) : 0;

  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    const uint64_t next = top->nextTimeSlot();
    if (limit != 0 && next > limit) {
      std::printf("TEST FAILED: watchdog, simulated time limit %" PRIu64 " reached\n", limit);
      std::fflush(stdout);
      return 1;
    }
    context->time(next);
  }

  top->final();
#if VM_COVERAGE
  context->coveragep()->forcePerInstance(true);
  context->coveragep()->write();
#endif
  std::printf("sim: end at time %" PRIu64 "\n", context->time());
  context->statsPrintSummary();
  return 0;
}
