// irq_entry.h: the set-up, start word and handlers of the entry programs (irq_entry_*.S), run by
// the test bench test irq_entry (dv/env/ib_test_irq_entry.sv), which drives irq_i[0] or nmi_i
// itself while the program's loop runs and measures each entry at the pins. Source 0 is an
// edge source at priority ENTRY_PRIO with its handler in ITCM; the handler saves what it uses,
// counts the entry and, at the last entry the program expects, returns to the program's end
// (it writes mepc before its mret, which pops as every return does, doc/irq.rst "Return").
#ifndef IRQ_ENTRY_H
#define IRQ_ENTRY_H

#include "ib_test.h"

// Kinds of the start word (ib_test_irq_entry)
#define ENTRY_KIND_PERIPH 1
#define ENTRY_KIND_DEVICE 2
#define ENTRY_KIND_NMI 3
#define ENTRY_KIND_UNCACHED 4
#define ENTRY_KIND_FENCEI 5
#define ENTRY_PRIO 3

#ifndef MNRET
// mnret (Smrnmi), which the toolchain does not assemble for this ISA string
#define MNRET .word 0x70200073
#endif

// Source 0: edge, priority ENTRY_PRIO, handler, enabled; the controller's master and hardware
// interrupt enables, mie.MEIE and mstatus.MIE. Uses t0, t1.
#define ENTRY_IRQ_SETUP(handler)       \
  li t0, IB_IRQC_BASE;                 \
  li t1, 1;                            \
  sw t1, 0x038(t0);                    \
  li t1, ENTRY_PRIO;                   \
  sw t1, 0x080(t0);                    \
  la t1, handler;                      \
  sw t1, 0x100(t0);                    \
  li t1, 1;                            \
  sw t1, 0x020(t0);                    \
  li t1, IB_IRQC_MER_ME | IB_IRQC_MER_HIE; \
  sw t1, 0x04C(t0);                    \
  li t1, IB_MIE_MEIE;                  \
  csrw mie, t1;                        \
  csrsi mstatus, IB_MSTATUS_MIE

// The start word: the test bench begins its rounds. Uses t0, t1.
#define ENTRY_START(kind, rounds)      \
  li t0, ((kind) << 16) | (rounds);    \
  li t1, IB_TB_IRQ_ARM;                \
  sw t0, 0(t1)

// A controller handler: counts its entry in the word at counter; at entry number limit it
// returns to finish instead of the interrupted instruction. Uses the stack (8 bytes).
#define ENTRY_HANDLER(label, counter, limit, finish) \
  .balign 4;                                         \
label:                                               \
  addi sp, sp, -8;                                   \
  sw t0, 0(sp);                                      \
  sw t1, 4(sp);                                      \
  la t1, counter;                                    \
  lw t0, 0(t1);                                      \
  addi t0, t0, 1;                                    \
  sw t0, 0(t1);                                      \
  addi t0, t0, -(limit);                             \
  bnez t0, 1f;                                       \
  la t0, finish;                                     \
  csrw mepc, t0;                                     \
1:                                                   \
  lw t1, 4(sp);                                      \
  lw t0, 0(sp);                                      \
  addi sp, sp, 8;                                    \
  mret

// The NMI entry at the mtvec base: an NMI is counted like ENTRY_HANDLER's entries and returns
// with mnret (to finish at entry number limit); an exception, which the program does not
// expect, goes on to the start-up code's entry (mnstatus.NMIE is 0 only in the NMI handler).
#define ENTRY_NMI_HANDLER(label, counter, limit, finish) \
  .balign 4;                                             \
label:                                                   \
  addi sp, sp, -8;                                       \
  sw t0, 0(sp);                                          \
  csrr t0, mnstatus;                                     \
  andi t0, t0, 8;                                        \
  bnez t0, 2f;                                           \
  sw t1, 4(sp);                                          \
  la t1, counter;                                        \
  lw t0, 0(t1);                                          \
  addi t0, t0, 1;                                        \
  sw t0, 0(t1);                                          \
  addi t0, t0, -(limit);                                 \
  bnez t0, 1f;                                           \
  la t0, finish;                                         \
  csrw mnepc, t0;                                        \
1:                                                       \
  lw t1, 4(sp);                                          \
  lw t0, 0(sp);                                          \
  addi sp, sp, 8;                                        \
  MNRET;                                                 \
2:                                                       \
  lw t0, 0(sp);                                          \
  addi sp, sp, 8;                                        \
  j ib_trap_entry

// The load loop of kinds 1 to 3: eight loads of the words at s1, each followed by an addi
// that counts it in a1.
#define ENTRY_LOAD_LOOP(label) \
label:                         \
  lw a0, 0(s1);                \
  addi a1, a1, 1;              \
  lw a0, 4(s1);                \
  addi a1, a1, 1;              \
  lw a0, 8(s1);                \
  addi a1, a1, 1;              \
  lw a0, 12(s1);               \
  addi a1, a1, 1;              \
  lw a0, 16(s1);               \
  addi a1, a1, 1;              \
  lw a0, 20(s1);               \
  addi a1, a1, 1;              \
  lw a0, 24(s1);               \
  addi a1, a1, 1;              \
  lw a0, 28(s1);               \
  addi a1, a1, 1;              \
  j label

// Eight distinct words at s1, written before the loop reads them (the model checks every value).
#define ENTRY_FILL_WORDS    \
  li t0, 0x5A000000;        \
  sw t0, 0(s1);             \
  addi t0, t0, 1;           \
  sw t0, 4(s1);             \
  addi t0, t0, 1;           \
  sw t0, 8(s1);             \
  addi t0, t0, 1;           \
  sw t0, 12(s1);            \
  addi t0, t0, 1;           \
  sw t0, 16(s1);            \
  addi t0, t0, 1;           \
  sw t0, 20(s1);            \
  addi t0, t0, 1;           \
  sw t0, 24(s1);            \
  addi t0, t0, 1;           \
  sw t0, 28(s1);            \
  fence

#endif  // IRQ_ENTRY_H
