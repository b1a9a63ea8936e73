// Record write buffer test, late hit select
#include "../rec_wbuf/rec_wbuf_harness.h"

int main(int argc, char** argv) { return rec_wbuf_tb::run("rec_wbuf_late", argc, argv); }
