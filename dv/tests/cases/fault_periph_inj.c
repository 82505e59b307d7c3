// fault_periph_inj.c: fault_periph.c without the cases in which the pins answer after the limit
// (doc/known-issues.rst): answers in time up to the limit cycle, INJ_PP and limit 0.
#define PERIPH_NO_PIN_TIMEOUT 1
#include "fault_periph.c"
