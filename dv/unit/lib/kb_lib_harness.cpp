#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vkb_lib_tb_core.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vkb_lib_tb_core>(context.get(), "tb");

  const uint64_t time_limit = 4000000;
  top->clk_i = 0;
  top->eval();
  while (!context->gotFinish() && context->time() < time_limit) {
    context->timeInc(1);
    top->clk_i = !top->clk_i;
    top->eval();
  }
  top->final();
#if VM_COVERAGE
  context->coveragep()->write();
#endif

  if (!context->gotFinish()) {
    std::printf("lib: harness stopped at its time limit\n");
    return 1;
  }
  return 0;
}
