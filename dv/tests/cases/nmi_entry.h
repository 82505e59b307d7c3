// nmi_entry.h: an entry at the mtvec base for assembly tests that take resumable NMIs
// (Smrnmi, doc/backend.rst: the NMI vector is the mtvec base; mnstatus.NMIE is 0 in the NMI
// handler and 1 in an exception handler). NMI_ENTRY(label, counter) places the entry at label:
// an NMI increments the word at counter and returns with mnret; an exception goes on to the
// start-up code's entry (ib_trap_entry) and its hook. Uses the stack (8 bytes).
// NMI_ENTRY_ACK(label, counter) does the same and first acknowledges the fault collector's NMI
// (NMI_ACK, written and read back: the collector's NMI is a level until then, doc/fault.rst).
#ifndef NMI_ENTRY_H
#define NMI_ENTRY_H

#ifndef MNRET
// mnret (Smrnmi), which the toolchain does not assemble for this ISA string
#define MNRET .word 0x70200073
#endif

#define NMI_ENTRY(label, counter) \
  .balign 4;                      \
label:                            \
  addi sp, sp, -8;                \
  sw t0, 0(sp);                   \
  csrr t0, mnstatus;              \
  andi t0, t0, 8;                 \
  bnez t0, 1f;                    \
  sw t1, 4(sp);                   \
  la t1, counter;                 \
  lw t0, 0(t1);                   \
  addi t0, t0, 1;                 \
  sw t0, 0(t1);                   \
  lw t1, 4(sp);                   \
  lw t0, 0(sp);                   \
  addi sp, sp, 8;                 \
  MNRET;                          \
1:                                \
  lw t0, 0(sp);                   \
  addi sp, sp, 8;                 \
  j ib_trap_entry

#define NMI_ENTRY_ACK(label, counter) \
  .balign 4;                          \
label:                                \
  addi sp, sp, -8;                    \
  sw t0, 0(sp);                       \
  csrr t0, mnstatus;                  \
  andi t0, t0, 8;                     \
  bnez t0, 1f;                        \
  sw t1, 4(sp);                       \
  li t0, 0x5000209C;                  \
  li t1, 1;                           \
  sw t1, 0(t0);                       \
  lw t1, 0(t0);                       \
  la t1, counter;                     \
  lw t0, 0(t1);                       \
  addi t0, t0, 1;                     \
  sw t0, 0(t1);                       \
  lw t1, 4(sp);                       \
  lw t0, 0(sp);                       \
  addi sp, sp, 8;                     \
  MNRET;                              \
1:                                    \
  lw t0, 0(sp);                       \
  addi sp, sp, 8;                     \
  j ib_trap_entry

#endif  // NMI_ENTRY_H
