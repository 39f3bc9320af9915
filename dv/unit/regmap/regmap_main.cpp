#include <memory>

#include "Vregmap_dump.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vregmap_dump>(context.get());
  top->eval();
  top->final();
  return 0;
}
