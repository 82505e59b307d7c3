// irq_work_nmi.S: irq_work with NMI traffic over the whole run and AMOs in every other atomic
// piece of work (run by ib_test_irq with +nmi_latency): make bench takes nmi_latency_cycles
// from it, the worst NMI entry latency over the interrupt workload, without and with host DMA.
#define IRQ_WORK_NMI 1
#define IRQ_WORK_AMO_MIX 1
#include "irq_work.S"
