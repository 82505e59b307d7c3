// trace_flt_reset.c: reset values of trace filter 0's address registers (doc/registers.rst,
// "Trace registers": 0x408 reads 0 and 0x410, the highest address traced, reads 0xFFFF_FFFE
// after the power-on reset, bit 0 reading 0), read before anything writes them; then a write
// of all ones to 0x410 reads back with bit 0 clear. A failed check ends the program with its
// code.
#include <stdint.h>

#include "ib_trace.h"

int main(void) {
  if (*ib_trace_reg(IB_TRACE_FILTER0_ADDR_HIGH) != 0xFFFFFFFEu) return 0x10;
  if (*ib_trace_reg(IB_TRACE_FILTER0_ADDR_LOW) != 0u) return 0x11;
  *ib_trace_reg(IB_TRACE_FILTER0_ADDR_HIGH) = 0xFFFFFFFFu;
  if (*ib_trace_reg(IB_TRACE_FILTER0_ADDR_HIGH) != 0xFFFFFFFEu) return 0x12;
  return 0;
}
