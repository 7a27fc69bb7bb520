// Simulator helpers of the codec unit testbenches, imported through DPI-C.
//
// A bound checker's failing assertion counts as a Verilator error; the tests raise the error
// limit so that the simulation goes on, poll the count each cycle and end with their single
// TEST FAILED line instead of an abort without one.
#include "verilated.h"

extern "C" int bnf_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

extern "C" void bnf_tb_error_limit(int n) { Verilated::threadContextp()->errorLimit(n); }
