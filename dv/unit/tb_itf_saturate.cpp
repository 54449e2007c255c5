#include "Vtb_itf_saturate.h"
#include "verilated.h"

int main(int argc, char** argv)
{
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vtb_itf_saturate top(&context);
  while (!context.gotFinish()) {
    top.i_clk = 0;
    top.eval();
    top.i_clk = 1;
    top.eval();
  }
  top.final();
  return 0;
}
