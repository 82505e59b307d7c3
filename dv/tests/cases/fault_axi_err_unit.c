// fault_axi_err_unit.c: fault_axi_err.c with the D-cache's own entry of each AXI error read and
// ignored (doc/known-issues.rst): checks the timeout unit's entries only.
#define CACHE_AXI_EVENTS_TOLERATED 1
#include "fault_axi_err.c"
