// Record write buffer test, priority hit select
#include "rec_wbuf_harness.h"

int main(int argc, char** argv) { return rec_wbuf_tb::run("rec_wbuf", argc, argv); }
