// irq_entry_device: interrupt entry behind a Device load in progress: irq_entry_periph's loop
// on eight words of the Device region (the test bench answers their reads 40 cycles after the
// AR, dv/env/ib_test_irq_entry.sv), the line raised at a random phase of a read on the bus.
#define ENTRY_BASE 0x60000100
#define ENTRY_KIND ENTRY_KIND_DEVICE
#include "irq_entry_periph.S"
