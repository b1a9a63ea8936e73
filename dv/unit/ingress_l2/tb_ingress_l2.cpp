// Ingress unit test, two-lane build with the large build's contexts
#define INGRESS_TB_NUM_CTX 256
#define INGRESS_TB_TWEAK_SLOT 0
#include "../ingress/ingress_tb.h"

int main(int argc, char** argv) { return ingress_tb::run_main(argc, argv, 2); }
