// fault_axi_unit.c: fault_axi.c with the D-cache's own entry of each AXI error or timeout read
// and ignored (doc/known-issues.rst): checks the timeout unit's entries only; it also gives
// axi_timeout_nmi_cycles to make bench.
#define CACHE_AXI_EVENTS_TOLERATED 1
#include "fault_axi.c"
