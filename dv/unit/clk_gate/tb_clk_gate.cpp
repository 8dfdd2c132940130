#include <cstdio>
#include <memory>
#include <random>

#include "Vmth_clk_gate.h"
#include "verilated.h"

namespace {

struct Inputs {
  bool rst_n = false;
  bool en = false;
  bool test_mode = false;
};

struct Counts {
  long checks = 0;
  long failures = 0;
  long test_open = 0;  // high phases opened by test mode alone
};

void fail(Counts& counts, long cycle, const char* what, int seen, int expected) {
  ++counts.failures;
  if (counts.failures <= 10) {
    std::printf("cycle %ld: %s %d, expected %d\n", cycle, what, seen, expected);
  }
}

// Inputs that change in the low phase are latched for the next high phase.
// Inputs that change in the high phase, as a flop on the rising edge would
// drive them, wait for the low phase after it.
void run(Vmth_clk_gate& dut, Counts& counts, long cycle, const Inputs& low, const Inputs& high) {
  dut.i_clk = 0;
  dut.i_rst_n = low.rst_n;
  dut.i_en = low.en;
  dut.i_test_mode = low.test_mode;
  dut.eval();
  const int open = low.en || !low.rst_n || low.test_mode;

  dut.i_clk = 1;
  dut.eval();
  ++counts.checks;
  if (dut.o_gclk != open) fail(counts, cycle, "gated clock at the rising edge", dut.o_gclk, open);
  if (open && low.test_mode && !low.en && low.rst_n) ++counts.test_open;

  dut.i_rst_n = high.rst_n;
  dut.i_en = high.en;
  dut.i_test_mode = high.test_mode;
  dut.eval();
  ++counts.checks;
  if (dut.o_gclk != open) fail(counts, cycle, "gated clock in the high phase", dut.o_gclk, open);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto dut = std::make_unique<Vmth_clk_gate>();
  Counts counts;
  long cycle = 0;

  // DIRECTED
  // Reset, closed, test mode with the enable low, then the enable alone.
  Inputs state;
  for (int i = 0; i < 4; ++i) run(*dut, counts, cycle++, state, state);
  state.rst_n = true;
  for (int i = 0; i < 4; ++i) run(*dut, counts, cycle++, state, state);
  Inputs next = state;
  next.test_mode = true;
  run(*dut, counts, cycle++, state, next);
  state = next;
  for (int i = 0; i < 16; ++i) run(*dut, counts, cycle++, state, state);
  next.test_mode = false;
  run(*dut, counts, cycle++, state, next);
  state = next;
  for (int i = 0; i < 4; ++i) run(*dut, counts, cycle++, state, state);
  state.en = true;
  for (int i = 0; i < 4; ++i) run(*dut, counts, cycle++, state, state);
  const long directed = counts.failures;
  std::printf("directed   %s\n", directed == 0 ? "pass" : "FAIL");

  // RANDOM
  // Test mode changes on rising edges only, as from a flop, and stays for runs
  // of cycles, so the assertion at the gate output sees long open stretches.
  std::mt19937 rng(7);
  state = Inputs{true, false, false};
  for (int i = 0; i < 20000; ++i) {
    next = state;
    next.en = (rng() % 4) == 0;
    next.rst_n = (rng() % 64) != 0;
    if ((rng() % 16) == 0) next.test_mode = !state.test_mode;
    run(*dut, counts, cycle++, state, next);
    state = next;
  }
  std::printf("random     %s\n", counts.failures == directed ? "pass" : "FAIL");

  dut->final();
  std::printf("%ld checks, %ld high phases opened by test mode alone, %ld failures\n", counts.checks,
              counts.test_open, counts.failures);
  return counts.failures == 0 && counts.test_open > 0 ? 0 : 1;
}
