// One-lane stealing unit test
#include "cts_harness.h"

int main(int argc, char** argv) {
  cts_tb::Harness harness("cts", 1, 64, argc, argv);
  return harness.run();
}
