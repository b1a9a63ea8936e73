// Two-lane stealing unit test
#include "../cts/cts_harness.h"

int main(int argc, char** argv) {
  cts_tb::Harness harness("cts_l2", 2, 256, argc, argv);
  return harness.run();
}
