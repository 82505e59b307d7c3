// bus_dead_aw_refuse.c: bus_dead_w_refuse.c with the write-back's AW never accepted (the
// data agent's W channel takes no beat before its address, as AXI4 allows a slave), then the
// same uncached store, fence and load through the isolated master (ib_test_bus_fault).
#define DEAD_AW
#include "bus_dead_w_refuse.c"
