// Simulation loop for a Verilator model with hierarchical blocks, named by HV_MODEL
#include "verilated.h"

#include <memory>

#include VL_STRINGIFY(HV_MODEL.h)

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);
  const std::unique_ptr<HV_MODEL> model{new HV_MODEL{context.get(), ""}};

  while (!context->gotFinish()) {
    model->eval();
    if (!model->eventsPending()) break;
    context->time(model->nextTimeSlot());
  }

  // Write the coverage before the final processes. The final process of a hierarchical block
  // deletes the block's model and its counters, so Verilator's own main (--main) reads them from
  // freed memory and writes wrong counts, or crashes once that memory has been returned.
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  model->final();
  context->statsPrintSummary();
  return 0;
}
