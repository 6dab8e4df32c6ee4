// Assertion failure count
#include "verilated.h"

extern "C" {

// Keep running after a failed assertion so that every test reports its own
void tb_assert_keep_going(void) { Verilated::threadContextp()->errorLimit(1 << 30); }

int tb_assert_failures(void) { return Verilated::threadContextp()->errorCount(); }
}
