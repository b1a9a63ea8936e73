// Ingress unit test, one-lane build
#include "ingress_tb.h"

int main(int argc, char** argv) { return ingress_tb::run_main(argc, argv, 1); }
