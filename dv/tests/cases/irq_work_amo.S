// irq_work_amo.S: irq_work with an AMO pair (amoadd.w, amoswap.w on DTCM) in every other
// atomic piece of work instead of LR/SC, so that requests also arrive while an AMO holds
// interrupts off from its locked read to its write; the entry and preemption latencies are
// measured against the same 20 cycles (ib_test_irq, +irq_latency).
#define IRQ_WORK_AMO_MIX 1
#include "irq_work.S"
