// irq_amo.S: irq_nest with AMOs (amoadd.w, amoswap.w on DTCM) in the main-line workload of its
// phase 7, so that controller requests arrive while an AMO is in the memory stage.
#define IRQ_NEST_AMO 1
#include "irq_nest.S"
