#include <memory>

#include "Vtb_top.h"
#include "verilated.h"

int main(int argc, char **argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->threads(1);
  context->commandArgs(argc, argv);

  // A failing test ends in $fatal. Keep running to the end of the time step
  // instead of exiting, so that its coverage is still written.
  context->fatalOnError(false);

  const std::unique_ptr<Vtb_top> top{new Vtb_top{context.get(), ""}};
  while (!context->gotFinish()) {
    top->eval();
    if (!top->eventsPending()) break;
    context->time(top->nextTimeSlot());
  }
  top->final();
  context->coveragep()->write();
  return context->gotError() ? 1 : 0;
}
