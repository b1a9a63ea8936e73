// Clock and reset edges shared by the unit testbenches
#pragma once

#include <verilated.h>

namespace sj_unit {

// A failed assertion then ends the run with the bench's own FAIL line instead of aborting
inline VerilatedContext* report_assertions() {
  VerilatedContext* context = Verilated::defaultContextp();
  context->fatalOnError(false);
  return context;
}

// Reset starts released and falls after time zero, so that the asynchronous reset sees an edge
template <typename Top>
void power_up(Top& top) {
  top.rst_n = 1;
  top.clk = 0;
  top.eval();
}

// Inputs settle with the clock low, where the bench samples the outputs of the cycle
template <typename Top>
void clock_low(Top& top) {
  top.clk = 0;
  top.eval();
}

// Rising edge; false once an assertion has failed
template <typename Top>
bool clock_high(Top& top) {
  top.clk = 1;
  top.eval();
  return !Verilated::defaultContextp()->gotError();
}

}  // namespace sj_unit
