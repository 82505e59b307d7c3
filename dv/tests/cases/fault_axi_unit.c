// fault_axi_unit.c: fault_axi.c with 16 posted stores that time out, their B answered 100 to
// 160 cycles after the address in steps of 4 (the limit is 40), so that the NMI of a timeout
// is measured at 16 phases of the poll loop; make bench takes axi_timeout_nmi_cycles from
// this run (the worst of the 16).
#define LATE_WRITES 16u
#define LATE_WRITE_STEP 4u
#include "fault_axi.c"
